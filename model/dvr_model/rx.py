"""Floating-point reference receiver: waveform in, payloads and status records out."""

import copy
from dataclasses import dataclass, field

import numpy as np

from . import chest, mimo, phy, sync, viterbi
from .demap import demap
from .track import Tracker

CAUSE_NONE = 0
CAUSE_ACQ_TIMEOUT = 1
CAUSE_HDR_CRC = 2
CAUSE_UNSUPPORTED = 3
CAUSE_PREEMPTED = 4
CAUSE_SIGNAL_LOST = 5

RSSI_ABSENT = -128
RATE_NAME = {(1, 2): "1/2", (2, 3): "2/3", (3, 4): "3/4"}


@dataclass
class RxConfig:
    n_chains: int = 4
    n_streams: int = 4
    chain_mask: int = 0xF
    narrow: bool = False
    # Input sample of the capture that the half-band decimator keeps first (0 or 1)
    phase: int = 0
    acquisition: sync.SyncConfig = field(default_factory=sync.SyncConfig)
    # Payload decoding with full traceback, or a sliding window of this many steps
    traceback_depth: int = None
    # Records for the other candidates of a fine boundary on a tie
    candidates: bool = False


@dataclass
class PacketResult:
    """One status record with the payload it delivers.

    start is the first STF sample in input samples (20 MS/s), and detected and
    end are the samples at which the packet was detected and left the air. rssi is in dB
    per chain (-128 when absent or disabled), sinr in 0.25 dB per stream,
    cfo in fs / 2^24 and sco in 2^-24, as the record carries them.
    """

    start: int
    cause: int
    hdr: dict = None
    hdr_crc_ok: bool = False
    pay_crc_ok: bool = False
    payload: bytes = b""
    rssi: list = field(default_factory=lambda: [RSSI_ABSENT] * 4)
    sinr: list = field(default_factory=lambda: [0] * 4)
    cfo: int = 0
    sco: int = 0
    slips: int = 0
    n_sym: int = 0
    detected: int = 0
    end: int = 0
    reach: int = None
    acq: object = None
    # The records with the fine boundary at the other candidates of a tie
    alternates: list = field(default_factory=list)


def _enabled_chains(samples, cfg):
    present = min(cfg.n_chains, samples.shape[0])
    return [c for c in range(present) if (cfg.chain_mask >> c) & 1]


def _rssi(raw, chains, stf_end, length=phy.STF_LEN - phy.STF_PERIOD):
    lo = max(stf_end - length, 0)
    out = [RSSI_ABSENT] * 4
    for i, c in enumerate(chains):
        power = np.mean(np.abs(raw[i, lo:stf_end]) ** 2)
        level = int(np.round(10 * np.log10(max(power, 1e-30))))
        out[c] = int(np.clip(level, -127, 127))
    return out


# Largest post-detection SINR a coefficient row holds (Q12.4)
ROW_SINR_MAX = 4095.9375

# Cycles from a window's last sample to the tracker's figures for it, the window
# and FFT budget plus the tracker budget. A packet that closes earlier records
# the figures of the symbol before.
TRACK_DELAY_CYCLES = 220 + 64
CYCLES_PER_SAMPLE = 3

# Cycles from the last header sample to the header result, in normal and in
# narrow mode. A record closed earlier carries no header.
HEADER_DELAY_CYCLES = 540
HEADER_DELAY_CYCLES_NARROW = 490

# Cycles from a data window's last sample to the detector's mean SINR for it,
# the tracker's delay plus the detector's latency and N_ss cycles per subcarrier.
# A record closed before the first data symbol's report has SINR 0.
DETECT_DELAY_CYCLES = TRACK_DELAY_CYCLES + 24


# Samples of the detector's count from the end of a symbol's window to the
# tracker's report of it, earliest and latest, in normal and in narrow mode.
# These are the spans measured on the design, not its budgets. A report also
# waits for the estimate its symbol is measured against: header symbol 0 for the
# fine boundary and the legacy estimate (samples from the start of T1), and data
# symbol 0 for the MIMO estimate (cycles from the end of the last training
# window). Each report comes 102 to 105 cycles after the one before.
REPORT_AFTER_WINDOW = {False: (86, 88), True: (42, 43)}
REPORT_AFTER_T1 = {False: (358, 370), True: (259, 272)}
REPORT_AFTER_TRAINING_CYCLES = (537, 570)
REPORT_GAP_CYCLES = (102, 105)

# Samples by which the design's loss run may start before or after the model's
LOSS_RUN_MARGIN = 1


def _samples_after(cycles, scale):
    return int(round(cycles / (CYCLES_PER_SAMPLE * scale)))


def header_delay(scale):
    """Samples of the mode's rate from the last header sample to the header result."""
    cycles = HEADER_DELAY_CYCLES_NARROW if scale == 2 else HEADER_DELAY_CYCLES
    return _samples_after(cycles, scale)


def _sinr_record(sinr):
    out = [0] * 4
    for s in range(sinr.shape[1]):
        mean = float(np.mean(np.minimum(sinr[:, s], ROW_SINR_MAX)))
        quarter_db = 4 * 10 * np.log10(max(mean, 1e-30))
        out[s] = int(np.clip(np.round(quarter_db), 0, 255))
    return out


class _Packet:
    """Demodulation state of one packet after acquisition."""

    def __init__(self, samples, acq, scfg, scale=1):
        self.acq = acq
        self.report_delay = _samples_after(TRACK_DELAY_CYCLES, scale)
        lo = max(acq.stf_end - phy.STF_LEN, 0)
        self.origin = lo

        # T1 and T2 are turned as the front end turns them, from the detection
        # through the early estimates to the coarse one. Every later sample also
        # carries the fine estimate, with its phase taken from the middle of T1
        # and T2 where the legacy estimate has its phase, which is what the
        # design's NCO phase jump and its prediction of header symbol 0 amount to.
        self.fine_join = sync.fine_join(acq)
        if acq.nco is None:
            self.samples = sync.rotate(samples[:, lo:], acq.coarse_cfo, lo)
        else:
            self.samples = samples[:, lo:] * np.exp(-2j * np.pi * acq.nco[lo:])
        n = np.arange(self.samples.shape[1]) + lo
        ahead = np.where(n >= acq.t1_start + 2 * phy.FFT_SIZE, n - sync.fine_phase_origin(acq), 0)
        self.samples = self.samples * np.exp(-2j * np.pi * acq.fine_cfo * ahead)
        self.tracker = Tracker()
        self.reports = []
        self.spans = []
        self.scale = scale
        self.position = acq.t1_start + phy.FFT_SIZE // 2

    def bins(self, start):
        """Spectrum of the window that starts at capture sample start, after slips."""
        self.tracker.advance(start - self.position)
        self.position = start
        first = start + self.tracker.offset - self.origin
        if first < 0 or first + phy.FFT_SIZE > self.samples.shape[1]:
            return None
        return phy.ofdm_demod(self.samples[:, first:first + phy.FFT_SIZE])

    def raw_bins(self, start):
        first = start - self.origin
        return phy.ofdm_demod(self.samples[:, first:first + phy.FFT_SIZE])

    @property
    def cfo_record(self):
        cycles = self.acq.cfo + self.tracker.freq / (2 * np.pi)
        return int(np.round(cycles * 2**24))

    def track(self, window, pilot_bins, expected, waits=None):
        """Tracker update from the symbol whose window starts at window, noting when it reports.

        waits is the earliest and latest sample of an estimate the report waits for.
        """
        self.tracker.update(pilot_bins, expected)
        ready = window + phy.FFT_SIZE + self.report_delay
        self.reports.append((ready, self.tracker.freq, self.tracker.rate, self.tracker.slips))

        # span of the design's report, for the record of a signal loss
        after = REPORT_AFTER_WINDOW[self.scale == 2]
        span = [window + phy.FFT_SIZE + after[0], window + phy.FFT_SIZE + after[1]]
        bounds = [waits] if waits else []
        if self.spans:
            gap = [cycles / (CYCLES_PER_SAMPLE * self.scale) for cycles in REPORT_GAP_CYCLES]
            bounds.append((self.spans[-1][0] + gap[0], self.spans[-1][1] + gap[1]))
        for early, late in bounds:
            span = [max(span[0], early), max(span[1], late)]
        self.spans.append(tuple(span))

    def header_waits(self):
        """Span of the fine boundary and legacy estimate that header symbol 0 waits for."""
        after = REPORT_AFTER_T1[self.scale == 2]
        return self.acq.t1_start + after[0], self.acq.t1_start + after[1]

    def waits_after(self, sample, cycles):
        """Span of an estimate ready the given earliest and latest cycles after sample."""
        return tuple(sample + value / (CYCLES_PER_SAMPLE * self.scale) for value in cycles)

    def loss_figures(self, sample, run_start):
        """Figures of a signal-loss record, and those of the other symbols the design may take.

        The record takes the last report before the loss run. Where a report's
        span, or the run start within its margin, leaves the order open, every
        choice that the spans allow gives a candidate.
        """
        def figures(count):
            return self._figures(sample, self.reports[:count])

        middle = [(early + late) / 2 for early, late in self.spans]
        chosen = sum(1 for ready in middle if ready < run_start)
        surely = sum(1 for _, late in self.spans if late < run_start - LOSS_RUN_MARGIN)
        maybe = sum(1 for early, _ in self.spans if early < run_start + LOSS_RUN_MARGIN)
        own = figures(chosen)
        others = []
        for count in range(surely, maybe + 1):
            other = figures(count)
            if other != own and other not in others:
                others.append(other)
        return own, others

    def _figures(self, sample, known):
        cycles = self.acq.coarse_cfo
        if sample >= self.fine_join:
            cycles += self.acq.fine_cfo
        if not known:
            return int(np.round(cycles * 2**24)), 0, 0
        _, freq, rate, slips = known[-1]
        cycles += freq / (2 * np.pi)
        sco = int(np.clip(np.round(rate * 2**24), -32768, 32767))
        return int(np.round(cycles * 2**24)), sco, -slips

    def figures_at(self, sample, cfg, tracked_until=None):
        """CFO, SCO and SLIPS of a record closed at sample, from what was known by then.

        The tracker's part comes from its reports up to tracked_until, the
        acquisition part from what was known at the close.
        """
        limit = sample if tracked_until is None else tracked_until
        return self._figures(sample, [report for report in self.reports if report[0] <= limit])

    @property
    def sco_record(self):
        return int(np.clip(np.round(self.tracker.rate * 2**24), -32768, 32767))


def _decode_header(packet, legacy, header_start, closed):
    """Header fields and CRC result, None without samples, or CLOSED when a window was cut."""
    hdr_coef = mimo.prep_basic(legacy.H[:, phy.DATA_BINS].T[:, :, None], legacy.noise_var)
    llrs = []
    for n in range(phy.HDR_SYMS):
        window = header_start + n * phy.SYM_LONG + phy.GI_LONG
        if closed(window):
            return CLOSED
        bins = packet.bins(window)
        if bins is None:
            return None
        expected = legacy.H[:, phy.PILOT_BINS] * phy.pilots(0, n)[None, :]
        waits = packet.header_waits() if n == 0 else None
        packet.track(window, bins[:, phy.PILOT_BINS], expected, waits)
        bins = bins * packet.tracker.correction()[None, :]
        soft, sinr = mimo.detect(bins[:, phy.DATA_BINS].T, hdr_coef, 1)
        llr = demap(soft[:, 0], sinr[:, 0], 1).reshape(-1)
        llrs.append(phy.deinterleave(llr, 1, phy.NUM_DATA, 0))
    bits = viterbi.decode(viterbi.depuncture(np.concatenate(llrs), "1/2"))
    return phy.parse_header(bits)


def _partial_payload(llrs, fields, symbols, held=0, depth=None):
    """Whole words of payload decoded from the first data symbols of a closed packet.

    held drops that many decoded bits at the end of each stream. The code's
    memory ties the last 6 bits to the coded bits of the next symbol, so after a
    signal loss they are decoded against noise.
    """
    entry = phy.MCS_TABLE[fields["mcs"]]
    nss = fields["nss"]
    bits = symbols * nss * entry.ndbps - (held * nss if symbols else 0)
    count = min(fields["length"], max(bits, 0) // 8) // 4 * 4
    if count == 0:
        return b""
    streams = []
    for s in range(nss):
        pairs = viterbi.depuncture(np.concatenate(llrs[s][:symbols]), RATE_NAME[entry.rate])
        streams.append(viterbi.decode(pairs, terminated=False, traceback_depth=depth))
    bits = phy.scramble(phy.stream_merge(streams), fields["seed"])
    return phy.bits_to_bytes(bits[: 8 * count])


def _reach(fields, symbols):
    """Whole words of payload that the data symbols up to symbols can carry."""
    entry = phy.MCS_TABLE[fields["mcs"]]
    return min(fields["length"], symbols * fields["nss"] * entry.ndbps // 8) // 4 * 4


# Header decoding stopped by the close of the packet
CLOSED = "closed"


def _receive_packet(raw, acq, chains, cfg, scale, close=None):
    """Demodulate one acquired packet.

    close is (sample, cause, onset) for an event that ends the packet on air
    early. Windows that end after that sample are never taken, and only the
    data symbols that ended before the onset of the event deliver bytes.
    """
    start = acq.t1_start - phy.STF_LEN - phy.LTF_GI
    result = PacketResult(start=int(start) * scale, cause=CAUSE_NONE)
    result.rssi = _rssi(raw, chains, acq.stf_end)
    packet = _Packet(raw, acq, cfg.acquisition, scale)
    result.acq = acq
    stop, stop_cause, onset = close or (raw.shape[1], CAUSE_SIGNAL_LOST, raw.shape[1])

    def closed(window_start):
        return window_start + phy.FFT_SIZE > stop

    def close_early():
        result.cause = stop_cause
        result.end = int(stop) * scale
        if stop_cause != CAUSE_SIGNAL_LOST:
            result.cfo, result.sco, result.slips = packet.figures_at(stop, cfg.acquisition)
            return result

        # A signal-loss record keeps the tracker's figures from before the power fell
        run_start = stop - cfg.acquisition.loss_time + 1
        own, others = packet.loss_figures(stop, run_start)
        result.cfo, result.sco, result.slips = own
        if cfg.candidates:
            for figures in others:
                other = copy.copy(result)
                other.cfo, other.sco, other.slips = figures
                other.alternates = []
                result.alternates.append(other)
        return result

    # legacy estimate
    t1 = acq.t1_start
    legacy = chest.legacy_estimate(packet.raw_bins(t1), packet.raw_bins(t1 + phy.FFT_SIZE))

    # header
    header_start = t1 + 2 * phy.FFT_SIZE
    training_start = header_start + phy.HDR_LEN
    decoded = _decode_header(packet, legacy, header_start, closed)
    if decoded is CLOSED:
        return close_early()
    header_ready = training_start - 1 + header_delay(scale)
    if close is not None and stop < header_ready:
        return close_early()
    result.end = int(training_start) * scale
    if decoded is None:
        result.cause = CAUSE_SIGNAL_LOST
        return result
    fields, crc_ok = decoded
    result.hdr, result.hdr_crc_ok = fields, crc_ok
    result.cfo, result.sco = packet.cfo_record, packet.sco_record
    if not crc_ok:
        result.cause = CAUSE_HDR_CRC
        return result
    if not phy.header_supported(fields, cfg.n_streams, len(chains)):
        result.cause = CAUSE_UNSUPPORTED
        return result

    nss, mcs = fields["nss"], fields["mcs"]
    entry = phy.MCS_TABLE[mcs]
    n_ltf = phy.n_ltf(nss)
    n_sym = phy.n_sym(fields["length"], mcs, nss)
    gi = phy.GI_SHORT if fields["sgi"] else phy.GI_LONG

    # stream training
    # Each symbol is rotated onto the tracked phase and ramp, so the new estimate
    # shares the loop's epoch. The FFT exponent step for training and data has
    # no effect in floating point.
    training = []
    training_windows = training_start + phy.GI_LONG + phy.SYM_LONG * np.arange(n_ltf)
    for window in training_windows:
        if closed(window):
            return close_early()
        bins = packet.bins(window)
        if bins is None:
            result.cause = CAUSE_SIGNAL_LOST
            return result
        training.append(bins * packet.tracker.correction()[None, :])
    H = chest.remove_cover(np.array(training), nss)
    if fields["bf"]:
        coef = mimo.prep_beamformed(H[phy.DATA_BINS], legacy.noise_var)
    else:
        H = chest.smooth(H, legacy.snr_db, phy.STREAM_SHIFTS[:nss])
        coef = mimo.prep_basic(H[phy.DATA_BINS], legacy.noise_var)
    pilot_channel = H[phy.PILOT_BINS]
    mimo_epoch = float(np.mean(training_windows))
    result.sinr = _sinr_record(coef.sinr_by_stream())

    # data symbols
    data_start = training_start + n_ltf * phy.SYM_LONG
    symbol_len = phy.FFT_SIZE + gi
    sinr_ready = (data_start + symbol_len
                  + _samples_after(DETECT_DELAY_CYCLES + phy.NUM_DATA * nss, scale))
    llrs = [[] for _ in range(nss)]
    for i in range(n_sym):
        window = data_start + i * symbol_len + gi
        if closed(window):
            clean = int(np.clip((onset - data_start) // symbol_len, 0, i))
            if stop_cause == CAUSE_SIGNAL_LOST:
                # The decoder runs on through the symbols between the loss and
                # its detection, so the record may carry their bytes, one symbol
                # more for the window count, but only the clean ones are payload
                result.payload = _partial_payload(llrs, fields, clean, phy.TAIL_BITS,
                                                  cfg.traceback_depth)
                result.reach = _reach(fields, i + 1)
            else:
                result.payload = _partial_payload(llrs, fields, clean, depth=cfg.traceback_depth)
            result.n_sym = i
            if stop < sinr_ready:
                result.sinr = [0] * 4
            return close_early()
        bins = packet.bins(window)
        if bins is None:
            result.cause = CAUSE_SIGNAL_LOST
            result.n_sym = i
            return result

        # The first data symbol is measured against the MIMO estimate, so both loop
        # gains take their step from that estimate's epoch, not from the last window.
        waits = None
        if i == 0:
            packet.tracker.measure_from(window - mimo_epoch)
            training_end = training_windows[-1] + phy.FFT_SIZE
            waits = packet.waits_after(training_end, REPORT_AFTER_TRAINING_CYCLES)
        pilot_values = np.array([phy.pilots(s, phy.HDR_SYMS + i) for s in range(nss)])
        expected = np.einsum("prs,sp->rp", pilot_channel, pilot_values)
        packet.track(window, bins[:, phy.PILOT_BINS], expected, waits)
        bins = bins * packet.tracker.correction()[None, :]
        soft, sinr = mimo.detect(bins[:, phy.DATA_BINS].T, coef, entry.nbpsc)
        for s in range(nss):
            llr = demap(soft[:, s], sinr[:, s], entry.nbpsc).reshape(-1)
            llrs[s].append(phy.deinterleave(llr, entry.nbpsc, entry.ncbps, s))
    result.n_sym = n_sym
    result.end = int(data_start + n_sym * symbol_len) * scale

    # decode, merge and descramble
    streams = []
    for s in range(nss):
        pairs = viterbi.depuncture(np.concatenate(llrs[s]), RATE_NAME[entry.rate])
        streams.append(viterbi.decode(pairs, traceback_depth=cfg.traceback_depth)[: -phy.TAIL_BITS])
    bits = phy.scramble(phy.stream_merge(streams), fields["seed"])
    payload = phy.bits_to_bytes(bits[: 8 * fields["length"]])
    result.payload = payload
    result.pay_crc_ok = phy.check_crc32(payload)
    result.cfo, result.sco = packet.cfo_record, packet.sco_record
    result.slips = -packet.tracker.slips
    return result


def _alternates(raw, acq, detection, metric, products, coarse, sums, chains, cfg, scale, close):
    """The packet's records with its fine boundary forced to each other candidate of a tie.

    Each keeps the close of the record with the rule's own boundary.
    """
    out = []
    for boundary in acq.alternates:
        forced = sync.acquire(raw, detection, metric, products, cfg.acquisition,
                              None if coarse is None else coarse[1], sums, cfg.narrow, boundary)
        if forced is None:
            continue
        result = _receive_packet(raw, forced, chains, cfg, scale, close)
        result.detected = detection.index * scale
        out.append(result)
    return out


def _timeout_record(raw, chains, detection, scfg, scale):
    start = detection.plateau_start - phy.STF_PERIOD - scfg.corr_length + 1
    record = PacketResult(start=int(max(start, 0)) * scale, cause=CAUSE_ACQ_TIMEOUT,
                          detected=detection.index * scale)
    plateau = detection.index + 1 - detection.plateau_start
    record.rssi = _rssi(raw, chains, detection.index + 1, plateau)
    return record


def _close_timeout(record, cause, closed, coarse, scale):
    """Close a record during acquisition, with the coarse CFO if its falling edge came first."""
    record.cause, record.end = cause, closed * scale
    if coarse is not None and coarse[0] < closed:
        record.cfo = int(np.round(coarse[1] * 2**24))


def receive(samples, cfg=None):
    """Every packet in the capture, in detection order, one record per detection.

    While a packet is on air, a stronger plateau preempts it and becomes the
    next detection, and the power monitor closes it when the signal is lost.
    The loss monitor starts at the fine boundary, because before it a packet
    without a signal closes on the acquisition timeout.

    The watchdog (cause 6) never expires here. Every window is taken as soon
    as its samples exist and nothing downstream stalls, so a packet leaves the
    air at its last data sample. That is PKT.WATCHDOG_MARGIN x 80 samples and
    1,200 cycles before the limit, and a 40 ppm clock offset moves it by less
    than 5 samples even for 4,095 bytes at MCS 0.
    """
    cfg = cfg or RxConfig()
    samples = np.atleast_2d(np.asarray(samples, dtype=complex))
    chains = _enabled_chains(samples, cfg)
    if not chains:
        return []
    raw = samples[chains]
    scale = 1
    if cfg.narrow:
        raw = sync.decimate(raw, cfg.phase)
        scale = 2
    scfg = cfg.acquisition
    metric, products = sync.delay_correlation(raw, scfg.corr_length)
    power = sync.moving_power(raw, scfg.corr_length)
    found = sync.plateaus(metric, power, scfg)
    rearm = int(round(scfg.rearm_time * phy.FS / scale))

    results = []
    gain, restart = sync.SEARCH_GAIN, None
    detection = sync.next_detection(found, 0, scfg)
    while detection is not None:
        preempt = sync.preemption(found, detection, scfg)

        # a gain step at the detection restarts the correlator
        before = gain, restart
        gain = sync.detection_gain(raw, detection, scfg)
        if gain != before[0]:
            restart = sync.detection_restart(detection, cfg.narrow)

        sums = sync.coarse_sums(raw, metric, products, detection, scfg, cfg.narrow, *before)
        coarse = sync.coarse_estimate(raw, metric, products, detection, scfg, cfg.narrow, *before)
        acq = sync.acquire(raw, detection, metric, products, scfg,
                           None if coarse is None else coarse[1], sums, cfg.narrow)
        timeout = detection.index + scfg.window
        if acq is not None and acq.t1_start > timeout:
            acq = None

        # acquisition timeout, unless a stronger plateau comes first
        if acq is None:
            record = _timeout_record(raw, chains, detection, scfg, scale)
            results.append(record)
            if preempt is not None and preempt.index <= timeout:
                _close_timeout(record, CAUSE_PREEMPTED, preempt.index, coarse, scale)
                detection = preempt
                continue
            _close_timeout(record, CAUSE_ACQ_TIMEOUT, timeout, coarse, scale)

            # a fall or rise since the detection re-arms at once
            fall = sync.rearm_after(metric, power, detection.power, detection.index + 1, scfg)
            if fall <= timeout:
                detection = sync.next_detection(found, timeout, scfg, in_progress=True)
                continue
            armed = sync.rearm_after(metric, power, detection.power, timeout + 1, scfg)
            detection = sync.next_detection(found, armed, scfg)
            continue

        # events that end the packet on air
        close = None
        lost = sync.signal_loss(power, detection.power, acq.t1_start, scfg)
        if lost is not None:
            close = (lost, CAUSE_SIGNAL_LOST, lost - scfg.loss_time - scfg.corr_length + 1)
        if preempt is not None and (close is None or preempt.index < close[0]):
            onset = preempt.plateau_start - scfg.corr_length - phy.STF_PERIOD + 1
            close = (preempt.index, CAUSE_PREEMPTED, onset)
        result = _receive_packet(raw, acq, chains, cfg, scale, close)
        if cfg.candidates:
            forced = _alternates(raw, acq, detection, metric, products, coarse, sums, chains, cfg,
                                 scale, close)
            result.alternates += [record for other in forced
                                  for record in [other] + other.alternates]
        for record in [result] + result.alternates:
            record.detected = detection.index * scale
        for record in result.alternates:
            record.alternates = []
        results.append(result)
        if result.cause == CAUSE_PREEMPTED:
            detection = preempt
            continue
        # the gain return restarts the detector's sums
        closed = result.end // scale
        gain, restart = sync.SEARCH_GAIN, closed + sync.END_RESTART_DELAY
        if restart < metric.size:
            metric = sync.restart_metric(raw, metric, restart, scfg)
            found = sync.plateaus(metric, power, scfg)
        armed = max(closed + rearm, detection.index + 1)
        detection = sync.next_detection(found, armed, scfg)

    # decimated set o is input sample 2 o + phase
    if cfg.narrow:
        for result in results:
            for record in [result] + result.alternates:
                record.start += cfg.phase
                record.detected += cfg.phase
                record.end += cfg.phase
    return results
