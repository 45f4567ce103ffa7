#!/usr/bin/env python3
"""Word-width study of dvr_mimo_prep on an integer model of its datapath.

quant.py check CASE_DIR    compares the model's rows with the bench's trace.txt bit for bit
quant.py study [draws]     prints the SINR loss against the floating-point prep per width
"""

import sys
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
sys.path.insert(0, str(ROOT / "rtl"))

from dvr_model import channel, mimo, phy  # noqa: E402
from gen_recip_rom import recip_seeds, rsqrt_seeds  # noqa: E402

RECIP_ROM = np.array(recip_seeds(), dtype=np.int64)
RSQRT_ROM = np.array(rsqrt_seeds(), dtype=np.int64)
NOISE_EXP_MAX = 12
CH_W = 16
SINR_W = 16
CANCEL_FRAC = 10
UNBIAS_FRAC = 16


@dataclass(frozen=True)
class Widths:
    entry_w: int = 24
    entry_frac: int = 6
    norm_w: int = 50
    mant_w: int = 16
    expo_w: int = 8
    q_w: int = 16


# Integer helpers, all on int64 arrays

def wrap(value, width):
    value = value & ((1 << width) - 1)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


def shift_round(value, shift):
    shift = np.broadcast_to(shift, np.shape(value))
    left = value << np.clip(-shift, 0, 62)
    right = (value + (np.int64(1) << np.clip(shift - 1, 0, 62))) >> np.clip(shift, 0, 62)
    return np.where(shift <= 0, left, np.where(shift >= 63, 0, right))


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def msb(value):
    out = np.zeros(np.shape(value), dtype=np.int64)
    for b in range(63):
        out = np.where((value >> b) & 1 == 1, b, out)
    return out


def normalize(x, lead, in_w):
    shifted = (x << (in_w - 1 - lead)) & ((1 << in_w) - 1)
    return shifted >> (in_w - 18) if in_w >= 18 else shifted << (18 - in_w)


def round_mant(y1, mant_w, expo, zero, expo_w):
    drop = 31 - mant_w
    rounded = (((y1 + (1 << (drop - 1))) & 0xFFFFFFFF) >> drop) & ((1 << (mant_w + 1)) - 1)
    carry = rounded >> mant_w == 1
    mant = np.where(carry, 1 << (mant_w - 1), rounded & ((1 << mant_w) - 1))
    expo = wrap(np.where(carry, expo + 1, expo), expo_w)
    mant = np.where(zero, (1 << mant_w) - 1, mant)
    return mant, np.where(zero, (1 << (expo_w - 1)) - 1, expo)


def rsqrt(x, in_w, in_frac, mant_w, expo_w):
    """dvr_rsqrt: x = m 2^(1 - mant_w) 2^-e squared, one Newton-Raphson step on a ROM seed."""
    lead = msb(x)
    odd = (lead & 1) ^ (in_frac & 1)
    expo = wrap((wrap(in_frac - lead + odd, expo_w + 1) >> 1) - 1, expo_w)
    f = normalize(x, lead, in_w)
    seed = RSQRT_ROM[(odd << 7) | ((f >> 10) & 0x7F)]
    g_s = (f * seed * seed) << odd
    t_half = ((((3 << 39) - g_s) & ((1 << 42) - 1)) >> 20) & ((1 << 21) - 1)
    return round_mant(seed * t_half, mant_w, expo, x == 0, expo_w)


def recip(x, in_w, in_frac, mant_w, expo_w):
    """dvr_recip: 1/x = m 2^(1 - mant_w) 2^e."""
    lead = msb(x)
    expo = wrap(in_frac - 1 - lead, expo_w)
    f = normalize(x, lead, in_w)
    seed = RECIP_ROM[(f >> 9) & 0xFF]
    t_two = ((((1 << 29) - f * seed) & ((1 << 30) - 1)) >> 8) & ((1 << 21) - 1)
    return round_mant(seed * t_two, mant_w, expo, x == 0, expo_w)


def noise_fields(code):
    """Mantissa and exponent of noise variance codes, exponent in bits 22:16."""
    code = np.asarray(code, dtype=np.int64)
    exponent = (code >> 16) & 0x7F
    return code & 0xFFFF, np.where(exponent & 0x40, exponent - 128, exponent)


def noise_codes(var):
    """Codes of variances in squared chan_t LSBs, mantissas in [2^15, 2^16)."""
    var = np.asarray(var, dtype=float)
    exponent = np.floor(np.log2(var)).astype(np.int64) - 15
    mant = np.round(var / 2.0**exponent).astype(np.int64)
    carry = mant >> 16
    mant, exponent = mant >> carry, exponent + carry
    over = exponent > NOISE_EXP_MAX
    mant, exponent = np.where(over, 0xFFFF, mant), np.where(over, NOISE_EXP_MAX, exponent)
    return ((exponent & 0x7F) << 16) | mant


def noise_variance(code):
    mant, exponent = noise_fields(code)
    return mant * 2.0**exponent


def square(value, w):
    return (value * value) & ((1 << w.norm_w) - 1)


def cnorm(column, w):
    total = np.zeros(column.shape[:-2], dtype=np.int64)
    for k in range(column.shape[-2]):
        total = (total + square(column[..., k, 0], w) + square(column[..., k, 1], w)) & (
            (1 << w.norm_w) - 1)
    return total


def project(q, column, w):
    """r = q^H a, then the column less r q for the update."""
    re = np.sum(q[..., 0] * column[..., 0] + q[..., 1] * column[..., 1], axis=-1)
    im = np.sum(q[..., 0] * column[..., 1] - q[..., 1] * column[..., 0], axis=-1)
    r = np.stack([saturate(shift_round(v, w.q_w - 1), w.entry_w) for v in (re, im)], axis=-1)
    prod_w = w.entry_w + w.mant_w + 1
    upd_re = wrap(q[..., 0] * r[..., None, 0] - q[..., 1] * r[..., None, 1], prod_w)
    upd_im = wrap(q[..., 0] * r[..., None, 1] + q[..., 1] * r[..., None, 0], prod_w)
    updated = np.stack([saturate(column[..., 0] - shift_round(upd_re, w.q_w - 1), w.entry_w),
                        saturate(column[..., 1] - shift_round(upd_im, w.q_w - 1), w.entry_w)],
                       axis=-1)
    return r, updated


def prep_fixed(H, nv, beamformed, w=Widths()):
    """Rows of the prep for integer channels H (n, n_rx, n_ss, complex) and noise codes nv (n,).

    Returns order, filter (with the row shift applied), cancel and SINR in the units of the
    float model, plus the raw row fields for the bit-exact check.
    """
    n, n_rx, n_ss = H.shape
    rows = n_rx + n_ss
    ef, nf, m = w.entry_frac, 2 * w.entry_frac, w.mant_w
    nv_mant, nv_exp = noise_fields(nv)
    idx = np.arange(n)

    # Sigma and the column words. An odd exponent doubles the radicand.
    radicand = nv_mant << (nv_exp & 1)
    s_mant, s_exp = rsqrt(radicand, 17, 0, m, w.expo_w)
    prod = np.where(radicand == 0, 0, radicand * s_mant)
    sigma = saturate(shift_round(prod, m - 1 - ef - (nv_exp >> 1) - s_exp), w.entry_w)
    cols = np.zeros((n, n_ss, rows, 2), dtype=np.int64)
    cols[:, :, :n_rx, 0] = wrap(np.transpose(H.real, (0, 2, 1)).astype(np.int64) << ef, w.entry_w)
    cols[:, :, :n_rx, 1] = wrap(np.transpose(H.imag, (0, 2, 1)).astype(np.int64) << ef, w.entry_w)
    if not beamformed:
        for s in range(n_ss):
            cols[:, s, n_rx + s, 0] = sigma
    ids = np.tile(np.arange(n_ss), (n, 1))
    norms = cnorm(cols, w)
    if beamformed:
        ids = np.argsort(-norms, axis=1, kind="stable")
        rank = np.argsort(ids, axis=1)

    steps = []
    resid = np.zeros((n, n_ss), dtype=np.int64)
    cancel = np.zeros((n, n_ss, n_ss, 2), dtype=np.int64)
    valid = np.zeros((n, n_ss, n_ss), dtype=bool)
    for i in range(n_ss):
        if not beamformed:
            pick = i + np.argmin(norms[:, i:], axis=1)
            for arr in (cols, ids, norms):
                first = arr[idx, i].copy()
                arr[idx, i] = arr[idx, pick]
                arr[idx, pick] = first
            pivot, pnorm, pcol = ids[:, i], norms[:, i], cols[:, i]
        else:
            pivot = ids[:, i]
            pnorm, pcol = norms[idx, pivot], cols[idx, pivot]
        inv_mant, inv_exp = rsqrt(pnorm, w.norm_w, nf, m, w.expo_w)
        inv_mant = np.where(pnorm == 0, 0, inv_mant)
        # q keeps q_w - 1 fraction bits
        q = saturate(shift_round(pcol * inv_mant[:, None, None],
                                 (ef - inv_exp + m - w.q_w)[:, None, None]), w.q_w)
        others = range(i + 1, n_ss) if not beamformed else range(n_ss)
        for j in others:
            r, updated = project(q, cols[:, j], w)
            if not beamformed:
                cols[:, j], norms[:, j] = updated, cnorm(updated, w)
                cancel[idx, i, ids[:, j]] = r
                valid[idx, i, ids[:, j]] = True
            else:
                other = (j != pivot)
                picked = other & (rank[:, j] < i)
                cancel[idx, i, j] = np.where(picked[:, None], r, 0)
                valid[idx, i, j] = picked
                later = other & ~picked
                resid[:, i] = np.where(later, (resid[:, i] + square(r[:, 0], w) + square(r[:, 1], w))
                                       & ((1 << w.norm_w) - 1), resid[:, i])
        steps.append((pivot.copy(), pnorm.copy(), inv_mant, inv_exp, q[:, :n_rx].copy()))

    # Row stage. The shifts are written for any width, and they equal the RTL's constants at
    # today's widths, where q has as many bits as the 1/sqrt mantissa.
    out = {k: [] for k in ("stream", "shift", "sinr", "filter", "cancel")}
    for i, (pivot, pnorm, inv_mant, inv_exp, q) in enumerate(steps):
        position = msb(pnorm)
        inv_square = ((inv_mant * inv_mant) >> m) & ((1 << m) - 1)
        den = (shift_round(nv_mant, -(nv_exp + nf)) + resid[:, i]) & ((1 << (w.norm_w + 1)) - 1)
        norm_mant = np.where(position >= m - 1, pnorm >> np.maximum(position - m + 1, 0),
                             pnorm << np.maximum(m - 1 - position, 0)) & ((1 << m) - 1)
        one = 1 << UNBIAS_FRAC
        mse = shift_round(nv_mant * inv_square, -(2 * inv_exp + nv_exp + 2 + UNBIAS_FRAC - m))
        mse = np.where((inv_mant == 0) | (mse > one), one, mse)
        unbias = one if beamformed else np.where(one - mse < one >> 6, one >> 6, one - mse)
        g_mant, g_exp = recip(np.broadcast_to(unbias, (n,)), 17, UNBIAS_FRAC, m, w.expo_w)
        d_mant, d_exp = recip(den, w.norm_w + 1, nf, m, w.expo_w)
        gain = inv_mant * g_mant
        gain_exp = wrap(inv_exp + g_exp, w.expo_w)
        snr_exp = wrap(position + d_exp, w.expo_w + 2)
        top = gain >> (2 * m - 1) == 1
        gain_mant = np.where(top, gain >> m, gain >> (m - 1)) & ((1 << m) - 1)
        gain_exp = wrap(np.where(top, gain_exp + 1, gain_exp), w.expo_w)
        sinr_max = ((1 << SINR_W) - 1) << (12 - 4)
        drop = 2 * (m - 1) + nf - 12 - snr_exp
        snr = np.where(snr_exp > nf + 14, sinr_max + 8192, shift_round(norm_mant * d_mant, drop))
        sinr = snr - (0 if beamformed else 4096)
        sinr = np.where((den == 0) | (sinr > sinr_max), sinr_max, np.maximum(sinr, 0))
        sinr = saturate(shift_round(sinr, 8), SINR_W + 1)
        wanted = 2 - gain_exp
        shift = np.clip(wanted, 0, 63)
        f_drop = (w.q_w - 1) + (m - 1) - 12 - gain_exp - shift
        c_drop = ef + m - 1 - CANCEL_FRAC - gain_exp
        filt = np.stack([saturate(shift_round(q[..., 0] * gain_mant[:, None], f_drop[:, None]), CH_W),
                         saturate(shift_round(-(q[..., 1] * gain_mant[:, None]), f_drop[:, None]), CH_W)],
                        axis=-1)
        canc = saturate(shift_round(cancel[:, i] * gain_mant[:, None, None], c_drop[:, None, None]), CH_W)
        canc = np.where(valid[:, i, :, None], canc, 0)
        for key, value in zip(out, (pivot, shift, sinr, filt, canc)):
            out[key].append(value)

    # Detection order: basic mode reverses the QR order
    det = list(range(n_ss))[::-1] if not beamformed else list(range(n_ss))
    raw = {key: np.stack([out[key][i] for i in det], axis=1) for key in out}
    scale = 2.0 ** (-raw["shift"].astype(float) - 12)
    coef = mimo.Coef(order=raw["stream"],
                     filter=(raw["filter"][..., 0] + 1j * raw["filter"][..., 1]) * scale[..., None],
                     cancel=(raw["cancel"][..., 0] + 1j * raw["cancel"][..., 1]) / 2.0**CANCEL_FRAC,
                     sinr=raw["sinr"] / 16.0)
    return coef, raw


# Checks on the bench cases

DATA_FREQ = np.where(phy.DATA_BINS >= 32, phy.DATA_BINS - 64, phy.DATA_BINS)
BAND_TOL = 0.05


def words_of(path):
    return [line.split() for line in path.read_text().split("\n") if line.strip()]


def load_case(case_dir):
    """Channel groups of every pass, received symbols and the model's soft symbols of a case."""
    case_dir = Path(case_dir)
    chmat = [list(map(int, w)) for w in words_of(case_dir / "chmat.txt")]
    # the bench builds have as many chains as streams
    n_rx = int(round(np.sqrt(len(chmat[0][7:]) // 2)))
    groups = {}
    for words in chmat:
        pkt, legacy, k, _, nss_m1, bf, nv = words[:7]
        entry = groups.setdefault((pkt, legacy), {"nss": nss_m1 + 1, "bf": bool(bf), "sc": [], "nv": [],
                                                  "h": []})
        entry["sc"].append(k)
        entry["nv"].append(nv)
        values = np.array(words[7:7 + 2 * n_rx * (nss_m1 + 1)])
        entry["h"].append((values[0::2] + 1j * values[1::2]).reshape(nss_m1 + 1, n_rx).T)
    symbols = {}
    for words in words_of(case_dir / "ysym.txt"):
        pkt, sym, kind, _, k, _, nbpsc, phase, ramp = map(int, words[:9])
        y = np.array(list(map(int, words[9:])))
        entry = symbols.setdefault((pkt, sym), {"legacy": int(kind == 2), "nbpsc": nbpsc, "y": {},
                                                "phase": phase, "ramp": ramp - (ramp >> 15 << 16)})
        entry["y"][k] = y[0::2] + 1j * y[1::2]
    soft = {}
    for w in words_of(case_dir / "soft.txt"):
        soft.setdefault((int(w[0]), int(w[1])), []).append(
            (int(w[3]), int(w[5]), int(w[6]), int(w[8]), float(w[9]) + 1j * float(w[10])))
    return case_dir, n_rx, groups, symbols, soft


def rows_of(case, w=Widths()):
    return {key: prep_fixed(np.array(g["h"]), np.array(g["nv"]), g["bf"], w) for key, g in case[2].items()}


def check(case):
    """Every row the bench traced against the model's, field by field."""
    name, n_rx, groups, _, _ = case
    traced = {}
    for words in words_of(name / "trace.txt"):
        if words[0] == "row":
            traced[tuple(map(int, words[1:5]))] = list(map(int, words[5:]))
    compared = mismatched = 0
    for (pkt, legacy), (_, raw) in rows_of(case).items():
        g = groups[(pkt, legacy)]
        for e, k in enumerate(g["sc"]):
            for step in range(g["nss"]):
                if (pkt, legacy, k, step) not in traced:
                    continue
                model = [int(raw["stream"][e, step]), int(raw["shift"][e, step]), int(raw["sinr"][e, step])]
                model += raw["filter"][e, step].ravel().tolist()
                model += [int(v) for s in range(n_rx) for v in
                          (raw["cancel"][e, step, s] if s < g["nss"] else (0, 0))]
                compared += 1
                if model != traced[(pkt, legacy, k, step)]:
                    mismatched += 1
                    if mismatched <= 5:
                        print("row", (pkt, legacy, k, step), "model", model, "rtl",
                              traced[(pkt, legacy, k, step)])
    print(f"{name.name}: {compared} rows compared, {mismatched} differ")
    return compared > 0 and mismatched == 0


def band_margin(case, w):
    """Worst soft-symbol error in the near-singular band as a share of the bench's limit.

    The detector is taken in floating point with the integer rows, so only the prep's
    rounding is counted.
    """
    _, _, groups, symbols, soft = case
    rows = rows_of(case, w)
    worst = 0.0
    for (pkt, sym), entry in symbols.items():
        coef = rows[(pkt, entry["legacy"])][0]
        sc = groups[(pkt, entry["legacy"])]["sc"]
        angle = (entry["phase"] + entry["ramp"] * DATA_FREQ[sc]) % 65536
        y = np.array([entry["y"][k] for k in sc]) * np.exp(-2j * np.pi * angle / 65536)[:, None]
        z, _ = mimo.detect(y, coef, entry["nbpsc"])
        for k, stream, risky, band, expected in soft.get((pkt, sym), []):
            if band and not risky:
                error = z[sc.index(k), stream] - expected
                limit = BAND_TOL * (1 + abs(expected.real) + abs(expected.imag))
                worst = max(worst, (abs(error.real) + abs(error.imag)) / limit)
    return worst


# Study

LEVEL = 900
SNRS = (25, 30, 35)
ABOVE = 40
MIN_SINR = 10
CASES = [(2, "basic"), (2, "beamformed"), (2, "singular"), (4, "basic"), (4, "beamformed"),
         (4, "singular")]


def draw(rng, n, kind, snr_db, level, count):
    """True channels, their chan_t estimates and the noise code of one packet each."""
    n_ltf = {1: 1, 2: 2, 3: 4, 4: 4}[n]
    truth, est, codes = [], [], []
    for _ in range(count):
        H = channel.multipath(rng, n, n, 50e-9).freq_response()[phy.DATA_BINS]
        if kind == "beamformed":
            u, s, _ = np.linalg.svd(H)
            H = u * s[:, None, :] + 0.05 * (rng.standard_normal(H.shape) + 1j * rng.standard_normal(H.shape))
        if kind == "singular":
            H[:, :, 1] = H[:, :, 0] * (0.8 + 0.3j) + 0.03 * H[:, :, 1]
        H = H * level / np.sqrt(np.mean(np.sum(np.abs(H) ** 2, axis=2)))
        var = level**2 / 10 ** (snr_db / 10)
        noise = rng.standard_normal(H.shape) + 1j * rng.standard_normal(H.shape)
        Hq = np.round(H + np.sqrt(var / n_ltf / 2) * noise)
        truth.append(H)
        est.append(np.clip(Hq.real, -32768, 32767) + 1j * np.clip(Hq.imag, -32768, 32767))
        codes.append(np.full(len(H), noise_codes(var)))
    return np.concatenate(truth), np.concatenate(est), np.concatenate(codes)


def extra_error(coef, ref, H, var):
    """Error power that the fixed-point rows add to the soft symbols of the float rows.

    The difference is independent of the channel estimation error, so the cross term of
    the two averages out and we leave it out.
    """
    n, _, n_ss = H.shape
    sc = np.arange(n)
    out = np.zeros((n, n_ss))
    for step in range(n_ss):
        s = ref.order[:, step]
        df = coef.filter[:, step] - ref.filter[:, step]
        dc = coef.cancel[:, step] - ref.cancel[:, step]
        error = np.sum(np.abs(np.einsum("kr,krj->kj", df, H) - dc) ** 2, axis=1)
        out[sc, s] = error + var * np.sum(np.abs(df) ** 2, axis=1)

    # Where two norms nearly tie, the rows may take another order. Both orders are valid,
    # so we compare the error of the two whole sets of rows there.
    other = np.any(coef.order != ref.order, axis=1)

    def part(c):
        return mse(mimo.Coef(c.order[other], c.filter[other], c.cancel[other], c.sinr[other]),
                   H[other], var[other])

    out[other] = np.maximum(part(coef) - part(ref), 0)
    return out


def mse(coef, H, var):
    """Error power of the soft symbols per subcarrier and stream, earlier decisions right."""
    n, _, n_ss = H.shape
    sc = np.arange(n)
    out = np.zeros((n, n_ss))
    for step in range(n_ss):
        s = coef.order[:, step]
        gains = np.einsum("kr,krj->kj", coef.filter[:, step], H)
        error = np.sum(np.abs(gains - coef.cancel[:, step] - np.eye(n_ss)[s]) ** 2, axis=1)
        out[sc, s] = error + var * np.sum(np.abs(coef.filter[:, step]) ** 2, axis=1)
    return out


def scenarios(draws, level=LEVEL, snrs=SNRS):
    rng = np.random.default_rng(7)
    out = []
    for n, kind in CASES:
        for snr in snrs:
            truth, est, codes = draw(rng, n, kind, snr, level, draws)
            var = noise_variance(codes)
            ref = (mimo.prep_beamformed if kind == "beamformed" else mimo.prep_basic)(est, var)
            out.append(((n, kind, snr), truth, est, codes, ref, mse(ref, truth, var)))
    return out


def loss(scenario, w):
    """Mean and 99th percentile of the SINR loss in dB over pairs of stream and subcarrier.

    Pairs of stream and subcarrier below MIN_SINR on the float rows are left out. They carry
    little of a 64-QAM code word, and on them a cancellation term can pass the +-32 of the
    row format, which costs the same at any width inside the prep.
    """
    (_, kind, _), truth, est, codes, ref, base = scenario
    coef, _ = prep_fixed(est, codes, kind == "beamformed", w)
    extra = extra_error(coef, ref, truth, noise_variance(codes))
    db = 10 * np.log10(1 + extra / base)[base <= 10 ** (-MIN_SINR / 10)]
    return np.mean(db), np.percentile(db, 99)


def entry_widths(frac):
    """Integer part sized for full-scale chan_t columns, norms for eight full-scale rows."""
    entry_w = 18 + frac
    return dict(entry_frac=frac, entry_w=entry_w, norm_w=2 * entry_w + 2)


def expo_needed(w):
    """Smallest exponent width that holds every exponent of the prep for any input.

    The row stage also keeps the leading-one position of a norm in this width.
    """
    nf = 2 * w.entry_frac
    lead = np.arange(w.norm_w + 1)
    inv = ((nf - lead[:-1] + ((lead[:-1] ^ nf) & 1)) >> 1) - 1
    sigma = ((-lead[:17] + (lead[:17] & 1)) >> 1) - 1
    unbias = 15 - np.arange(10, 17)
    den = nf - 1 - lead
    # a mantissa that rounds up to 2 raises its exponent, and so does the gain's normalization
    gain = np.array([inv.min() + unbias.min(), inv.max() + unbias.max() + 3])
    values = np.concatenate([inv, inv + 1, sigma, sigma + 1, unbias + 1, den, den + 1, gain, lead[:-1]])
    return next(b for b in range(2, 16) if values.min() >= -(1 << (b - 1))
                and values.max() <= (1 << (b - 1)) - 1)


WIDE = Widths(entry_w=28, entry_frac=10, norm_w=58, mant_w=20, q_w=20)
PROPOSED = Widths(entry_w=23, entry_frac=5, norm_w=48, expo_w=7)
LOSS_ONLY = Widths(entry_w=22, entry_frac=4, norm_w=46, mant_w=14, expo_w=7, q_w=14)
WIDTH_SETS = [("today", Widths()), ("ENTRY_FRAC 5", replace(Widths(), **entry_widths(5))),
              ("ENTRY_FRAC 4", replace(Widths(), **entry_widths(4))),
              ("MANT_W 15", replace(Widths(), mant_w=15, q_w=15)), ("proposed", PROPOSED),
              ("loss budget only", LOSS_ONLY)]


def table(sets, settings):
    print(f"{'':<24}" + "".join(f"{n}x{n} {kind:<14}" for n, kind in CASES))
    for name, w in settings:
        for level, cases in sets:
            worst = {}
            for scenario in cases:
                key = scenario[0][:2]
                mean, p99 = loss(scenario, w)
                old = worst.get(key, (0.0, 0.0))
                worst[key] = (max(old[0], mean), max(old[1], p99))
            print(f"{name:<16} {level:>6} " + "".join(f"{m:.3f} / {p:.3f}    " for m, p in worst.values()),
                  flush=True)


def study(draws):
    print(f"Mean / 99th percentile SINR loss in dB, worst of {SNRS} dB, {draws} channels per case")
    target = [("target", scenarios(draws))]
    both = target + [("-6 dB", scenarios(draws, level=LEVEL / 2))]
    table(both, [("today", Widths()), ("wide", WIDE)])
    table(target, [(f"ENTRY_FRAC {f}", replace(Widths(), **entry_widths(f))) for f in (5, 4, 3, 2)])
    table(target, [(f"MANT_W {m}", replace(Widths(), mant_w=m, q_w=m)) for m in (15, 14, 13, 12)])
    table(both, [("proposed", PROPOSED), ("loss only", LOSS_ONLY),
                 ("EF 3, MANT_W 14", replace(LOSS_ONLY, **entry_widths(3))),
                 ("EF 4, MANT_W 13", replace(LOSS_ONLY, mant_w=13, q_w=13))])
    print(f"Above the operating point, at {ABOVE} dB")
    table([("target", scenarios(draws, snrs=(ABOVE,))),
           ("-6 dB", scenarios(draws, level=LEVEL / 2, snrs=(ABOVE,)))],
          [("today", Widths()), ("wide", WIDE), ("proposed", PROPOSED), ("loss only", LOSS_ONLY)])
    for name, w in (("today", Widths()), ("proposed", PROPOSED), ("loss only", LOSS_ONLY)):
        print(f"{name}: exponents need {expo_needed(w)} bits")


def main():
    if sys.argv[1] == "check":
        cases = [load_case(d) for d in sys.argv[2:]]
        if not cases:
            sys.exit("no case folder given")
        exact = all([check(case) for case in cases])
        print("Near-singular soft symbols, worst error as a share of the bench's limit")
        for name, w in WIDTH_SETS:
            margins = [band_margin(case, w) for case in cases]
            over = sum(m > 1 for m in margins)
            print(f"  {name:<18} {max(margins):.2f}, {over} of {len(cases)} cases over")
        sys.exit(0 if exact else 1)
    study(int(sys.argv[2]) if len(sys.argv) > 2 else 150)


if __name__ == "__main__":
    main()
