"""Packet detection, timing and carrier acquisition."""

import itertools
from dataclasses import dataclass

import numpy as np
from . import phy

DELAY = phy.STF_PERIOD

# After a gain change the detector ignores SETTLE samples, refills its sums from
# zero and decides on a sample once READY products are in them
SETTLE = 16
READY = 8

# Correlator restarts, in sets after the detection that steps the gain and after
# the first set past a packet's end. A restart drops the sets still in the
# correlator's pipeline, two at 20 MS/s and one at the narrow mode's 10 MS/s.
RESTART_DELAY = 6
RESTART_DELAY_NARROW = 3
END_RESTART_DELAY = 3
IN_FLIGHT = 2
IN_FLIGHT_NARROW = 1

# products in the coarse CFO sums
COARSE_SPAN = 128

# AGC register defaults, with the model's samples at the search gain
SEARCH_GAIN = 64
AGC_TARGET = 20
GAIN_MAX = 127


@dataclass
class SyncConfig:
    """Acquisition settings, lengths in samples at the processing rate."""

    # detection on the normalized delay correlation
    corr_length: int = 32
    threshold: float = 0.5
    plateau: int = 32
    max_plateau: int = 200
    fall_timeout: int = 320
    long_plateau: int = phy.STF_LEN

    # packet supervision at the register defaults (ACQ.WINDOW, PKT.*)
    window: int = 24 * 16
    preempt_margin: float = 6.0
    loss_threshold: float = 10.0
    loss_time: int = 10 * 16
    rearm_time: float = 2e-6

    # the fine estimate joins the acquisition frequency this many samples after
    # the falling edge, once the matched-filter search has ended

    # matched-filter search on the 1-bit filter, fractions in 1/16 of the peak
    # (first_fraction is ACQ.FINE_FRACTION)
    search_half_width: int = 24
    # the search starts this many positions ahead of the expected T2, so that a
    # coarse boundary 25 samples late leaves T2 inside it
    search_lead: int = 28
    energy_window: int = 16
    first_fraction: int = 8
    first_reach: int = 4
    last_fraction: int = 8
    last_span: int = 6
    backoff_first: int = 2
    backoff_last: int = 4
    # a single later output at the fraction, nearer the first path, backs the
    # window off by one more than a pair
    single_fraction: int = 8
    single_span: int = 5
    backoff_single: int = 5
    # a pair strong_from or more positions after the first path needs an output
    # at strong_fraction of the peak, or every pair from strong_from - 1 on
    strong_fraction: int = 9
    strong_from: int = 5

    # T2 is present when the rms of the filter over bound_span positions, summed
    # over chains, reaches bound_rms[chains - 1] somewhere in the search
    bound_span: int = 8
    bound_rms: tuple = (195, 364, 507, 644)

    # A path test within this many output counts of its threshold is a tie at
    # the design's input precision: the single outputs against a fraction of
    # the peak, the pairs against a fraction of the largest pair, and the
    # outputs against the peak itself
    tie_margin: float = 44.0
    tie_margin_pair: float = 60.0
    tie_margin_peak: float = 55.0


@dataclass
class Detection:
    index: int
    plateau_start: int
    level: float
    power: float = 0.0


@dataclass
class Plateau:
    """A run of the correlation above threshold, or the part of one after a power rise.

    stop is the last sample of the plateau, qualify the sample at which it has
    lasted cfg.plateau samples (None when it ended earlier), power the mean
    summed power at that sample.
    """

    start: int
    stop: int
    qualify: int = None
    level: float = 0.0
    power: float = 0.0


@dataclass
class Acquisition:
    stf_end: int
    t1_start: int
    first_path: int
    last_path: int
    coarse_cfo: float
    fine_cfo: float
    # NCO phase in turns for every set of the capture up to the fine correction
    nco: np.ndarray = None
    # Moves of the boundary that a tie of the path tests allows (see tie_shifts)
    ties: tuple = ()

    @property
    def alternates(self):
        """T1 starts of the other candidates when the boundary sits on a tie."""
        return [self.t1_start + move for move in self.ties]

    @property
    def cfo(self):
        return self.coarse_cfo + self.fine_cfo


# Odd-offset taps of the front end's half-band decimator, in units of 2^-16, for
# offsets 1, 3, ..., 19 from the centre tap of 1/2
HALFBAND_ODD = (20728, -6564, 3550, -2163, 1351, -830, 487, -265, 128, -56)


def halfband_taps():
    """The 39 taps of the front end's half-band filter, with zeros at even offsets."""
    centre = 2 * len(HALFBAND_ODD) - 1
    taps = np.zeros(2 * centre + 1)
    taps[centre] = 0.5
    for j, value in enumerate(HALFBAND_ODD):
        taps[centre - 2 * j - 1] = taps[centre + 2 * j + 1] = value / 2.0 ** 16
    return taps


def decimate(samples, phase=0):
    """Half-band filter and keep every second sample from sample phase, with no net delay.

    phase 0 keeps the first sample of the capture, as the front end does when the
    capture starts on an even input count from its restart, and phase 1 the second.
    """
    taps = halfband_taps()
    filtered = np.array([np.convolve(x, taps, mode="same") for x in samples])
    return filtered[:, phase::2]


def delay_correlation(samples, length):
    """Normalized delay-16 correlation summed over chains, and its raw terms."""
    products = np.sum(samples[:, DELAY:] * np.conj(samples[:, :-DELAY]), axis=0)
    power = np.sum(np.abs(samples[:, DELAY:]) ** 2, axis=0)
    products = np.concatenate([np.zeros(DELAY, complex), products])
    power = np.concatenate([np.zeros(DELAY), power])

    # moving sums ending at each sample
    csum = np.concatenate([[0], np.cumsum(products)])
    psum = np.concatenate([[0], np.cumsum(power)])
    n = np.arange(samples.shape[1])
    lo = np.maximum(n - length + 1, 0)
    corr = csum[n + 1] - csum[lo]
    energy = psum[n + 1] - psum[lo]
    metric = np.abs(corr) / np.maximum(energy, 1e-30)
    return metric, products


def restart_metric(samples, metric, start, cfg):
    """The normalized correlation with the detector's sums restarted at sample start.

    The gain returns to the search gain when a packet closes, and the restart
    keeps every product that spans the packet's end out of the sums. Without it
    the correlation of noise against the packet's last samples, normalized by
    the noise power alone, rises far above the threshold for about 40 samples
    after a strong packet ends.
    """
    out = metric.copy()
    first = min(start + SETTLE, metric.size)
    out[start:first] = 0.0
    if first < metric.size:
        fresh, _ = delay_correlation(samples[:, first:], cfg.corr_length)
        fresh[:DELAY + READY - 1] = 0.0
        out[first:] = fresh
    return out


def moving_power(samples, length):
    """Power summed over chains and averaged over the last length samples."""
    power = np.sum(np.abs(samples) ** 2, axis=0)
    csum = np.concatenate([[0], np.cumsum(power)])
    n = np.arange(power.size)
    lo = np.maximum(n - length + 1, 0)
    return (csum[n + 1] - csum[lo]) / length


def db_ratio(db):
    return 10.0 ** (db / 10)


def plateaus(metric, power, cfg):
    """Every plateau of the capture in time order.

    Once a plateau has qualified, a power rise of more than the preemption
    margin over its qualifying power ends it and starts a new one, so a packet
    can be found on top of a tone.
    """
    above = np.concatenate([[False], metric >= cfg.threshold, [False]])
    edges = np.flatnonzero(np.diff(above.astype(np.int8)))
    rise = db_ratio(cfg.preempt_margin)
    out = []
    for run_start, run_end in zip(edges[0::2], edges[1::2]):
        start = int(run_start)
        while True:
            qualify = start + cfg.plateau - 1
            if qualify >= run_end:
                out.append(Plateau(start, int(run_end) - 1))
                break
            level = float(np.mean(metric[start:qualify + 1]))
            reference = float(power[qualify])
            jumps = np.flatnonzero(power[qualify + 1:run_end] > rise * reference)
            stop = qualify + int(jumps[0]) if jumps.size else int(run_end) - 1
            out.append(Plateau(start, stop, qualify, level, reference))
            if not jumps.size:
                break
            start = stop + 1
    return out


def _detection(plateau, index):
    return Detection(index, plateau.start, plateau.level, plateau.power)


def next_detection(found, armed, cfg, in_progress=False):
    """First detection once detection is armed at sample armed.

    A plateau is a detection at its qualifying sample. With in_progress set, a
    plateau that qualified earlier, is still above threshold and has not yet
    lasted longer than the short training is taken at once.
    """
    for plateau in found:
        if plateau.qualify is None or plateau.stop < armed:
            continue
        if plateau.qualify >= armed:
            return _detection(plateau, plateau.qualify)
        if in_progress and armed - plateau.start < cfg.long_plateau:
            return _detection(plateau, armed)
    return None


def preemption(found, detection, cfg):
    """First plateau after the detection whose power is above the preemption margin."""
    limit = db_ratio(cfg.preempt_margin) * detection.power
    for plateau in found:
        if plateau.qualify is None or plateau.qualify <= detection.index:
            continue
        if plateau.power > limit:
            return _detection(plateau, plateau.qualify)
    return None


def signal_loss(power, locked, first, cfg):
    """Sample at which the power has been below the loss level for the loss time, or None."""
    low = np.concatenate([power[first:] < locked / db_ratio(cfg.loss_threshold), [False]])
    edges = np.flatnonzero(np.diff(np.concatenate([[False], low]).astype(np.int8)))
    for run_start, run_end in zip(edges[0::2], edges[1::2]):
        if run_end - run_start >= cfg.loss_time:
            return first + int(run_start) + cfg.loss_time - 1
    return None


def rearm_after(metric, power, locked, start, cfg):
    """First sample from start on with the correlation below threshold or a power rise.

    Returns metric.size when there is none.
    """
    rise = power[start:] > db_ratio(cfg.preempt_margin) * locked
    hits = np.flatnonzero((metric[start:] < cfg.threshold) | rise)
    return start + int(hits[0]) if hits.size else metric.size


def detect(metric, start, cfg):
    """First qualified plateau at or after start; None when there is none."""
    above = metric >= cfg.threshold
    n = start
    size = metric.size
    while n < size:
        hits = np.flatnonzero(above[n:])
        if hits.size == 0:
            return None
        first = n + hits[0]
        if first + cfg.plateau > size:
            return None
        misses = np.flatnonzero(~above[first:first + cfg.plateau])
        if misses.size == 0:
            index = first + cfg.plateau - 1
            level = float(np.mean(metric[first:index + 1]))
            return Detection(index, first, level)
        n = first + misses[0]
    return None


def falling_edge(metric, detection, cfg):
    """End of the short training from the falling edge, or None on a timeout or a tone.

    The edge is the first sample below half the correlation at the detection
    sample, as the detector keeps it, and not half the plateau's mean. In narrow
    mode at 30 dB the two references put the edge 2 samples apart, the coarse
    CFO then differs by about 250 Hz and the 1-bit filter's first path by a
    sample.
    """
    limit = min(metric.size, detection.index + cfg.fall_timeout)
    half = metric[detection.index] / 2
    below = np.flatnonzero(metric[detection.index:limit] < half)
    if below.size == 0:
        return None
    fall = detection.index + below[0]
    if fall - detection.plateau_start > cfg.max_plateau:
        return None
    return fall - cfg.corr_length // 2 + 1


def detection_gain(samples, detection, cfg):
    """Gain index set at a detection, from the strongest chain's power over the plateau."""
    lo = max(detection.index + 1 - cfg.corr_length, 0)
    power = np.max(np.mean(np.abs(samples[:, lo:detection.index + 1]) ** 2, axis=1))
    level = 10 * np.log10(max(power, 1e-30))
    return int(np.clip(SEARCH_GAIN + np.round(-AGC_TARGET - level), 0, GAIN_MAX))


def detection_restart(detection, narrow=False):
    return detection.index + (RESTART_DELAY_NARROW if narrow else RESTART_DELAY)


def coarse_sums(samples, metric, products, detection, cfg, narrow=False, gain=SEARCH_GAIN,
                restart=None):
    """(falling-edge sample, first product of the span, held sum) of a detection, or None.

    gain is the gain index in force at the detection and restart the
    correlator's last restart before it, None for none.

    A detection that steps the gain restarts the correlator, and the falling
    edge is the first ready set of the refilled correlation below half the
    detection's level. The span starts at the settled gain, and the sum the
    correlator held at the restart comes scaled back by the gain step.
    """
    step = detection_gain(samples, detection, cfg) - gain
    earlier = 0.0
    ready = detection.index + 1
    first = DELAY if restart is None else restart + SETTLE + DELAY
    if step:
        change = detection_restart(detection, narrow)
        held = change - (IN_FLIGHT_NARROW if narrow else IN_FLIGHT)
        earlier = np.sum(products[max(held - COARSE_SPAN, first):held]) * 10.0 ** (-step / 10)
        metric = restart_metric(samples, metric, change, cfg)
        first = change + SETTLE + DELAY
        ready = first + READY - 1

    limit = min(metric.size, detection.index + cfg.fall_timeout)
    below = np.flatnonzero(metric[ready:limit] < metric[detection.index] / 2)
    if below.size == 0:
        return None
    fall = ready + int(below[0])
    if fall - detection.plateau_start > cfg.max_plateau:
        return None
    return fall, first, earlier


def span_sum(products, first, earlier, end):
    """The coarse sum up to product end - 1, at most COARSE_SPAN products, and the held sum."""
    lo = max(first, end - COARSE_SPAN)
    return (np.sum(products[lo:end]) if end > lo else 0.0) + earlier


def coarse_estimate(samples, metric, products, detection, cfg, narrow=False, gain=SEARCH_GAIN,
                    restart=None):
    """(falling-edge sample, coarse CFO) of a detection, or None without a falling edge.

    The record of a packet that closes during acquisition carries this estimate
    from the falling edge on. The estimate sums the products from the settled
    gain up to 16 sets before the edge (see coarse_sums) and adds the held sum.
    """
    sums = coarse_sums(samples, metric, products, detection, cfg, narrow, gain, restart)
    if sums is None:
        return None
    fall, first, earlier = sums
    total = span_sum(products, first, earlier, fall - cfg.corr_length // 2 + 1)
    return fall, float(np.angle(total) / (2 * np.pi * DELAY))


# NCO events in sets, at 20 MS/s and in narrow mode. The set NCO_RESET after the
# detection set takes phase 0. From the next set on, each set's early sum (the
# coarse sum as if the falling edge were that set's) steps the phase from
# EARLY_LAG sets later, and the coarse estimate steps it from COARSE_LAG sets
# after the falling edge.
NCO_RESET = (5, 3)
EARLY_LAG = (8, 4)
COARSE_LAG = (13, 7)
# The correlator's output trails the set entering the front end by this many sets
CORR_LAG = (5, 3)


def nco_phase(products, detection, sums, coarse, size, cfg, narrow=False):
    """NCO phase in turns for every set of the capture, as the front end turns the packet.

    The phase is 0 at the set NCO_RESET after the detection and runs on at the
    early estimates until the coarse update (see NCO_RESET). Sets before the
    reset are given phase 0.
    """
    mode = int(narrow)
    fall, first, earlier = sums
    reset = detection.index + NCO_RESET[mode]
    update = fall + COARSE_LAG[mode]
    freq = np.zeros(size)
    freq[min(update, size):] = coarse
    csum = np.concatenate([[0], np.cumsum(products)])
    for step in range(reset + 1 + EARLY_LAG[mode], min(update, size)):
        taken = step - EARLY_LAG[mode]
        end = taken - CORR_LAG[mode] - cfg.corr_length // 2 + 1
        lo = max(first, end - COARSE_SPAN)
        total = (csum[end] - csum[lo] if end > lo else 0.0) + earlier
        freq[step] = np.angle(total) / (2 * np.pi * DELAY) if total != 0 else 0.0
    phase = np.zeros(size)
    if reset < size - 1:
        phase[reset + 1:] = np.cumsum(freq[reset:size - 1])
    return phase


def coarse_cfo(products, stf_end, detection):
    """Carrier offset in cycles per sample from the delay-16 products over the STF.

    The detection's gain change restarts the correlator, which forms its first
    product SETTLE + DELAY samples later, and the estimate sums the products from
    there to the falling edge, at most 128 of them. A detection so late that no
    product follows the settled gain falls back on the 128 products before it.
    """
    lo = max(stf_end - 128, detection.index + SETTLE + DELAY, DELAY)
    hi = stf_end
    if lo >= hi:
        lo, hi = max(detection.index + 1 - 128, DELAY), detection.index + 1
    acc = np.sum(products[lo:hi])
    return float(np.angle(acc) / (2 * np.pi * DELAY))


# The fine correction reaches the NCO in the guard of header symbol 1, and a
# record closed from then on carries it
FINE_JOIN = 213


def fine_join(acq):
    """First sample whose record CFO includes the fine estimate."""
    return acq.t1_start + FINE_JOIN


def fine_phase_origin(acq):
    """Sample at which the fine correction's phase is 0, the middle of T1 and T2."""
    return acq.t1_start + phy.FFT_SIZE


def rotate(samples, cycles_per_sample, origin=0):
    n = np.arange(samples.shape[1]) + origin
    return samples * np.exp(-2j * np.pi * cycles_per_sample * n)


def ltf_template():
    """1-bit LTF body: signs of I and Q."""
    body = phy.ofdm_body(phy.ltf_bins())
    return np.sign(body.real) + 1j * np.sign(body.imag)


def one_bit(values):
    return np.where(values.real < 0, -1, 1) + 1j * np.where(values.imag < 0, -1, 1)


def part_magnitude(value):
    """max(8 M, 7 M + 4 m) of the larger and smaller parts M and m."""
    major = np.maximum(np.abs(value.real), np.abs(value.imag))
    minor = np.minimum(np.abs(value.real), np.abs(value.imag))
    return np.maximum(8 * major, 7 * major + 4 * minor)


def matched_filter(samples, first, count):
    """1-bit matched filter for k = first .. first + count - 1, summed over chains.

    Both the samples and the template are hard limited, and a clean match gives
    1,024 per chain, as in the acquisition unit.
    """
    template = np.conj(ltf_template())
    out = np.zeros(count)
    for i in range(count):
        k = first + i
        if k < 0 or k + phy.FFT_SIZE > samples.shape[1]:
            continue
        parts = (one_bit(samples[:, k:k + phy.FFT_SIZE]) * template).sum(axis=1)
        out[i] = part_magnitude(parts).sum()
    return out


def search_window(samples, stf_end, cfg):
    """(position of the best window's first output, its outputs), or None when T2 is judged absent.

    Positions count samples of the segment, and an output at position k
    correlates the samples from k - 64 on.
    """
    half = cfg.search_half_width
    first = stf_end + phy.LTF_GI + phy.FFT_SIZE - cfg.search_lead
    mf = matched_filter(samples, first, 2 * half + cfg.energy_window)

    span = np.convolve(mf ** 2, np.ones(cfg.bound_span), mode="valid")
    if span.max() < cfg.bound_span * cfg.bound_rms[samples.shape[0] - 1] ** 2:
        return None

    energy = np.convolve(mf ** 2, np.ones(cfg.energy_window), mode="valid")[:2 * half + 1]
    best = int(np.argmax(energy))
    return first + best, mf[best:best + cfg.energy_window]


def path_tests(window, cfg):
    """Every threshold test of the path rules, as 16 x output - fraction x reference.

    A test passes at 0 or above. "first", "single" and "strong" compare each
    output with the window peak, "pair" each sum of two neighbours with the
    largest sum, and "peak" each output with the peak, where only the peak passes.
    """
    peak = window.max()
    pairs = window[:-1] + window[1:]
    leader = 16.0 * (window - peak)
    leader[int(np.argmax(window))] = np.inf
    return dict(first=16 * window - cfg.first_fraction * peak,
                single=16 * window - cfg.single_fraction * peak,
                pair=16 * pairs - cfg.last_fraction * pairs.max(),
                strong=16 * window - cfg.strong_fraction * peak,
                peak=leader)


def place_paths(window, tests, cfg):
    """(anchor, first path, last path) as positions in the window, from the path tests."""
    # At 3 dB noise ahead of the channel's paths can pass the fraction, so the
    # first path lies at most first_reach positions ahead of the peak
    peak_at = int(np.flatnonzero(tests["peak"] >= 0)[0])
    near = np.arange(window.size) >= peak_at - cfg.first_reach
    passed = np.flatnonzero((tests["first"] >= 0) & near)
    earliest = int(passed[0]) if passed.size else peak_at

    # Pairs far behind the first path may be sidelobes of a strong first path
    offset = np.arange(window.size - 1) - earliest
    passing = tests["pair"] >= 0
    strong = tests["strong"] >= 0
    backed = (offset < cfg.strong_from) | strong[:-1] | strong[1:]
    for k in np.flatnonzero(offset >= cfg.strong_from):
        backed[k] |= bool(passing[earliest + cfg.strong_from - 1:k].all())
    late = np.flatnonzero(passing & backed & (offset >= 0) & (offset <= cfg.last_span))
    anchor = earliest - cfg.backoff_first
    latest = earliest
    if late.size:
        latest = int(late[-1])
        anchor = max(anchor, latest - cfg.backoff_last)
    position = np.arange(window.size) - earliest
    single = np.flatnonzero((tests["single"] >= 0) & (position >= 0)
                            & (position <= cfg.single_span))
    if single.size:
        anchor = max(anchor, int(single[-1]) - cfg.backoff_single)
        latest = max(latest, int(single[-1]))
    return anchor, earliest, latest


def reverse_tests(tests, chosen, cfg):
    """The path tests with every (kind, position) in chosen reversed.

    With equal fractions the first-path and single-output tests of an output
    are one comparison and turn together. Reversing a peak test makes that
    output the peak.
    """
    out = {key: values.copy() for key, values in tests.items()}
    for kind, i in chosen:
        if kind == "peak":
            out["peak"][:] = -1
            out["peak"][i] = 0
            continue
        kinds = [kind]
        if kind in ("first", "single") and cfg.first_fraction == cfg.single_fraction:
            kinds = ["first", "single"]
        for key in kinds:
            out[key][i] = -1 if out[key][i] >= 0 else 0
    return out


def tie_shifts(window, cfg):
    """Moves of the boundary, in samples, that the path tests within their tie margins allow.

    Each test within the margins is reversed alone and with each other one, at
    most one peak test at a time, and every boundary other than the rule's own
    is a candidate. An empty tuple means the boundary is not tied.
    """
    tests = path_tests(window, cfg)
    anchor = place_paths(window, tests, cfg)[0]
    margins = dict(first=cfg.tie_margin, single=cfg.tie_margin, pair=cfg.tie_margin_pair,
                   peak=cfg.tie_margin_peak, strong=cfg.tie_margin)
    near = [(kind, i) for kind in ("first", "pair", "peak", "strong")
            for i in range(tests[kind].size)
            if abs(tests[kind][i]) < 16 * margins[kind]]
    if cfg.first_fraction != cfg.single_fraction:
        near += [("single", i) for i in range(window.size)
                 if abs(tests["single"][i]) < 16 * margins["single"]]
    moves = set()
    for count in (1, 2):
        for chosen in itertools.combinations(near, count):
            if sum(kind == "peak" for kind, _ in chosen) > 1:
                continue
            moves.add(place_paths(window, reverse_tests(tests, chosen, cfg), cfg)[0] - anchor)
    moves.discard(0)
    return tuple(sorted(moves, key=lambda move: (abs(move), move)))


def fine_timing(samples, stf_end, cfg):
    """T1 window start from the 1-bit matched filter on T2; None when T2 is judged absent.

    Returns (window start, first path, last path). The legacy cyclic shifts put
    copies of T2 up to 6 samples ahead of the unshifted one, so the window backs
    off from the last significant pair of outputs, and from the last single
    output at half the peak, as well as from the first path.
    """
    found = search_window(samples, stf_end, cfg)
    if found is None:
        return None
    start, window = found
    anchor, earliest, latest = place_paths(window, path_tests(window, cfg), cfg)
    base = start - phy.FFT_SIZE
    return base + anchor, base + earliest, base + latest


def fine_cfo(samples, t1_start, skip=0):
    """Residual offset in cycles per sample from the T1/T2 correlation.

    The first skip products are left out, because their T1 sets were turned
    before the coarse update.
    """
    t1 = samples[:, t1_start:t1_start + phy.FFT_SIZE]
    t2 = samples[:, t1_start + phy.FFT_SIZE:t1_start + 2 * phy.FFT_SIZE]
    skip = min(max(skip, 0), phy.FFT_SIZE - 1)
    return float(np.angle(np.sum(t2[:, skip:] * np.conj(t1[:, skip:]))) / (2 * np.pi * phy.FFT_SIZE))


def acquire(samples, detection, metric, products, cfg, coarse=None, sums=None, narrow=False,
            boundary=None):
    """Coarse boundary, both CFO stages and fine timing; None on an acquisition timeout.

    coarse is the detector's coarse CFO (see coarse_estimate), or None to sum the
    products up to the falling edge as if the detection had restarted the correlator.
    With the detector's sums (see coarse_sums) the sets are turned as the front
    end turns them (see nco_phase), and otherwise at the coarse CFO from the
    first sample of the capture. boundary forces the T1 start, as the other
    candidate of a tie, and the fine CFO is then taken there.
    """
    stf_end = falling_edge(metric, detection, cfg)
    if stf_end is None:
        return None
    if coarse is None:
        coarse = coarse_cfo(products, stf_end, detection)
    if sums is None:
        phase = np.arange(samples.shape[1]) * coarse
        skip = 0
    else:
        phase = nco_phase(products, detection, sums, coarse, samples.shape[1], cfg, narrow)
        skip = sums[0] + COARSE_LAG[int(narrow)]

    lo = max(stf_end - phy.STF_LEN, 0)
    hi = min(samples.shape[1], stf_end + phy.LTF_LEN + 2 * cfg.search_half_width + 64)
    segment = samples[:, lo:hi] * np.exp(-2j * np.pi * phase[lo:hi])
    found = search_window(segment, stf_end - lo, cfg)
    if found is None:
        return None
    start, window = found
    anchor, earliest, latest = place_paths(window, path_tests(window, cfg), cfg)
    base = start - phy.FFT_SIZE + lo
    t1_start, first_path, last_path = base + anchor, base + earliest, base + latest
    ties = ()
    if boundary is None:
        ties = tie_shifts(window, cfg)
    else:
        t1_start = boundary
    if t1_start + 2 * phy.FFT_SIZE > hi:
        return None
    fine = fine_cfo(segment, t1_start - lo, skip - t1_start if sums is not None else 0)
    return Acquisition(stf_end, t1_start, first_path, last_path, coarse, fine, phase, ties)
