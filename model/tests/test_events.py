import numpy as np
import pytest

from dvr_model import cases, channel, phy, rx, sync
from dvr_model.tx import TxParams, packet_samples, transmit

SEED = 3
SUPERVISION = sync.SyncConfig()


def receive(case):
    cfg = rx.RxConfig(n_chains=case.n_chains, n_streams=case.n_streams,
                      chain_mask=case.chain_mask, narrow=case.narrow)
    return rx.receive(case.samples, cfg)


def check_closed_early(record, sent, cause):
    assert record.cause == cause
    assert record.hdr_crc_ok and not record.pay_crc_ok
    for key in ("length", "mcs", "nss", "seed"):
        assert record.hdr[key] == sent.info.fields[key]

    # whole words, all of them from symbols before the event
    delivered = len(record.payload)
    assert 0 < delivered <= sent.delivered and delivered % 4 == 0
    assert record.payload == sent.info.payload[:delivered]
    assert 0 < record.n_sym < sent.info.n_sym


def check_decoded(record, sent):
    assert record.cause == rx.CAUSE_NONE
    assert record.hdr_crc_ok and record.pay_crc_ok
    assert record.payload == sent.info.payload
    assert abs(record.start - sent.start) <= 8


@pytest.mark.parametrize("rise", [10.0, 20.0])
def test_preempt_in_payload(rise):
    case = cases.build("preempt", SEED, [f"rise={rise}"])
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_PREEMPTED, rx.CAUSE_NONE]
    first, second = records
    check_closed_early(first, case.sent[0], rx.CAUSE_PREEMPTED)
    check_decoded(second, case.sent[1])

    # the preempting plateau is the new detection
    assert second.detected == first.end
    assert case.sent[1].start < second.detected < case.sent[1].start + phy.STF_LEN

    # The symbols that overlap the stronger packet have not been reported by the
    # close, so the figures come from clean symbols (no offsets in this case)
    assert abs(first.cfo) <= cases.record_cfo(2e3, False)
    assert abs(first.sco) <= cases.record_sco(2.0)


def preempted_pair(field, delay, nss=1):
    """Records of a packet preempted delay samples into field by one 10 dB stronger."""
    rng = np.random.default_rng(41)
    link = channel.multipath(rng, 4, nss)
    params = [TxParams(length=100, mcs=2, nss=nss, seed=0x21 + n) for n in range(2)]
    waves = [transmit(p, rng=rng) for p in params]
    first = channel.propagate(waves[0][0], link, -30.0, rng=rng)
    second = channel.propagate(waves[1][0], link, -20.0, rng=rng)
    lead = 400
    arrival = lead + waves[0][1].offsets[field] + delay
    capture = np.zeros((4, arrival + second.shape[1] + lead), complex)
    channel.place(capture, first, lead)
    channel.place(capture, second, arrival)
    capture += channel.awgn(rng, 4, capture.shape[1], 1e-6)
    records = rx.receive(capture, rx.RxConfig())
    assert [r.cause for r in records] == [rx.CAUSE_PREEMPTED, rx.CAUSE_NONE]
    assert records[1].payload == waves[1][1].payload
    return records, {key: lead + value for key, value in waves[0][1].offsets.items()}


@pytest.mark.parametrize("field", ["header", "training"])
def test_preempt_before_payload(field):
    # 20 samples into the training the close still comes before the header result
    records, _ = preempted_pair(field, 20)
    assert records[0].payload == b"" and records[0].n_sym == 0
    assert records[0].hdr is None and not records[0].hdr_crc_ok


@pytest.mark.parametrize("delay, header", [(20, False), (100, False), (130, True), (280, True)])
def test_preempted_record_has_header_after_its_result(delay, header):
    # The header result comes 540 cycles (180 samples) after the last header sample
    records, offsets = preempted_pair("training", delay, nss=4)
    first = records[0]
    assert first.n_sym == 0
    assert (first.end - (offsets["training"] - 1) >= 180) == header
    assert (first.hdr is not None) == header == first.hdr_crc_ok
    if header:
        assert first.hdr["nss"] == 4 and first.hdr["length"] == 100


@pytest.mark.parametrize("delay, header", [(0, False), (30, True)])
def test_narrow_record_has_header_after_its_result(delay, header):
    # In narrow mode the result comes 490 cycles (82 samples) after the last
    # header sample, and the preemption closes about 65 samples after the arrival
    length, mcs, nss = 300, 2, 2
    data = phy.PREAMBLE_LEN + phy.n_ltf(nss) * phy.SYM_LONG
    at = (phy.PREAMBLE_LEN + delay - data) / (packet_samples(length, mcs, nss) - data)
    case = cases.build("preempt", SEED, ["rise=10", f"at={at:.6f}", f"mcs={mcs}",
                                         f"length={length}", f"nss={nss}", "narrow=1"])
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_PREEMPTED, rx.CAUSE_NONE]
    first, sent = records[0], case.sent[0]
    assert first.n_sym == 0
    last = sent.start + sent.info.offsets["training"] - 1
    assert (first.end - last >= 2 * 82) == header
    assert (first.hdr is not None) == header == first.hdr_crc_ok


def test_signal_loss_closes_and_rearms():
    case = cases.build("signal_loss", SEED)
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_SIGNAL_LOST, rx.CAUSE_NONE]
    first, second = records
    check_closed_early(first, case.sent[0], rx.CAUSE_SIGNAL_LOST)
    check_decoded(second, case.sent[1])

    # closed after the loss time, and searching again within 2 us
    sent = case.sent[0]
    data = sent.start + sent.info.offsets["data"]
    cut = data + int(0.5 * (sent.info.n_samples - sent.info.offsets["data"]))
    earliest = cut + SUPERVISION.loss_time
    assert earliest <= first.end <= earliest + 2 * SUPERVISION.corr_length
    assert first.end < case.sent[1].start < second.detected


def test_signal_loss_after_preemption():
    # The stronger packet arrives in the short packet's long training and loses its
    # signal half way through its payload, after the short packet has ended
    settings = ["rise=20", "at=-0.05", "lost=0.5", "first_length=100", "mcs=3", "length=400"]
    case = cases.build("preempt", SEED, settings)
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_PREEMPTED, rx.CAUSE_SIGNAL_LOST]
    first, second = records
    assert len(first.payload) == 0
    check_closed_early(second, case.sent[1], rx.CAUSE_SIGNAL_LOST)
    assert case.sent[0].start + case.sent[0].info.n_samples < second.end


def test_signal_loss_alone():
    case = cases.build("signal_loss", SEED, ["follow=0", "at=0.3"])
    records = receive(case)
    assert len(records) == 1
    check_closed_early(records[0], case.sent[0], rx.CAUSE_SIGNAL_LOST)


@pytest.mark.parametrize("lost_at", [120, 232])
def test_signal_loss_before_the_fine_boundary_times_out(lost_at):
    # In the short training and in T1 the loss monitor has not started, so the
    # record is an acquisition timeout with the coarse estimate alone
    case = cases.build("signal_loss", 1125, ["mcs=3", "length=300", f"lost_at={lost_at}"])
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
    lost, packet = records
    assert lost.detected < case.sent[0].start + lost_at
    assert lost.end - lost.detected == SUPERVISION.window
    assert lost.hdr is None and lost.payload == b"" and lost.n_sym == 0
    assert lost.sinr == [0, 0, 0, 0] and lost.sco == 0 and lost.slips == 0
    assert abs(lost.cfo) <= cases.record_cfo(2.6e3, False)
    check_decoded(packet, case.sent[1])


def test_signal_loss_holds_the_bits_tied_to_noise():
    # The MCS 3 packet vanishes right after its 44th data symbol (396 bytes). The
    # last 6 bits depend on the noise symbol after it, so 392 bytes are payload,
    # and the record may carry the bytes of every window taken before the close.
    case = cases.build("signal_loss", 1121, ["mcs=3", "length=800", "n_rx=2", "streams=2"])
    record = receive(case)[0]
    sent = case.sent[0]
    assert record.cause == rx.CAUSE_SIGNAL_LOST
    assert len(record.payload) == 392
    assert record.payload == sent.info.payload[:392]
    taken = record.n_sym + 1
    assert record.reach == min(800, taken * phy.MCS_TABLE[3].ndbps // 8) // 4 * 4
    assert record.reach > 396


def test_stray_trigger_rearms_at_timeout():
    case = cases.build("stray_trigger", SEED)
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
    stray, packet = records
    assert stray.end - stray.detected == SUPERVISION.window
    assert stray.payload == b"" and stray.hdr is None

    # re-armed at once, with 90 samples of short training still to come
    sent = case.sent[1]
    assert packet.detected == stray.end
    assert packet.detected - sent.start == phy.STF_LEN - 90
    check_decoded(packet, sent)


def test_stray_trigger_short_burst_qualified_plateau():
    # The packet's plateau has qualified before the timeout and is taken at it
    case = cases.build("stray_trigger", SEED, ["stray_len=96", "left=40"])
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
    assert records[1].detected == records[0].end
    assert records[1].detected - case.sent[1].start == phy.STF_LEN - 40
    check_decoded(records[1], case.sent[1])


def own_plateau_qualifies(case, sent):
    """A plateau of the capture qualifies inside the packet's own short training."""
    metric, _ = sync.delay_correlation(case.samples, SUPERVISION.corr_length)
    power = sync.moving_power(case.samples, SUPERVISION.corr_length)
    return any(p.qualify is not None and sent.start <= p.qualify < sent.start + phy.STF_LEN
               for p in sync.plateaus(metric, power, SUPERVISION))


def test_stray_trigger_seeds():
    # Every packet whose own short training holds a plateau decodes after the stray's
    # timeout. At 3 dB some do not (seed 7), and those are lost with or without a stray.
    for seed in range(1, 25):
        try:
            case = cases.build("stray_trigger", seed)
        except ValueError:
            continue  # the burst alone gives no detection
        sent = case.sent[1]
        records = receive(case)
        assert records[0].cause == rx.CAUSE_ACQ_TIMEOUT
        assert records[0].end - records[0].detected == SUPERVISION.window
        found = [r for r in records[1:] if abs(r.start - sent.start) <= 8]
        if found and found[0].pay_crc_ok:
            check_decoded(found[0], sent)
            continue
        assert not own_plateau_qualifies(case, sent), f"seed {seed}"


def test_packet_on_top_of_tone():
    # A tone holds the correlation up, so only the packet's power rise re-arms
    rng = np.random.default_rng(43)
    wave, info = transmit(TxParams(length=100, mcs=2, nss=1, seed=0x31), rng=rng)
    packet = channel.propagate(wave, channel.multipath(rng, 4, 1), -30.0, rng=rng)
    lead = 1500
    total = lead + packet.shape[1] + 2000
    capture = channel.tone(rng, 4, total, 1.1e6, 1e-5) + channel.awgn(rng, 4, total, 1e-6)
    channel.place(capture, packet, lead)

    # the tone after the packet is a new plateau and times out once more
    records = rx.receive(capture, rx.RxConfig())
    assert [r.cause for r in records] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE, rx.CAUSE_ACQ_TIMEOUT]
    assert records[0].detected < lead - SUPERVISION.window
    assert lead < records[1].detected < lead + phy.STF_LEN
    assert records[1].payload == info.payload
    assert records[2].detected > records[1].end


def test_rearm_waits_for_fall_or_rise():
    # No fall and no rise since the detection: a plateau under way at the timeout is not taken
    metric = np.concatenate([np.zeros(50), np.full(1000, 0.9), np.zeros(50)])
    power = np.ones(metric.size)
    found = sync.plateaus(metric, power, SUPERVISION)
    assert len(found) == 1 and found[0].qualify == 50 + SUPERVISION.plateau - 1
    detection = sync.next_detection(found, 0, SUPERVISION)
    timeout = detection.index + SUPERVISION.window
    assert sync.next_detection(found, timeout, SUPERVISION) is None
    assert sync.rearm_after(metric, power, detection.power, timeout, SUPERVISION) == 1050

    # a rise of more than the margin splits the plateau and qualifies again
    power[600:] = 5.0
    found = sync.plateaus(metric, power, SUPERVISION)
    assert [p.start for p in found] == [50, 600]
    assert sync.next_detection(found, timeout, SUPERVISION).index == 600 + SUPERVISION.plateau - 1


def test_timeout_record_carries_coarse_cfo():
    # A short training alone has its falling edge, so the coarse estimate is in the record
    case = cases.build("order", 2, ["cfo=-80e3"])
    records = receive(case)
    assert [r.cause for r in records] == [0, 1, 0, 1, 0]
    # the stray burst comes at 30 dB and the weak packet at 8 dB
    want = cases.record_cfo(-80e3, False)
    for record, tolerance in zip(records[1::2], (4e3, 12e3)):
        assert abs(record.cfo - want) <= cases.record_cfo(tolerance, False)
        assert record.sco == 0 and record.slips == 0


def detector_coarse(raw, detected, narrow, first_set):
    """Coarse CFO record value by the detector's rule, for a detection that steps the gain.

    first_set is the first set taken after the correlator's last restart before
    the detection.
    """
    products = np.zeros(raw.shape[1], complex)
    products[16:] = np.sum(raw[:, 16:] * np.conj(raw[:, :-16]), axis=0)
    power = np.zeros(raw.shape[1])
    power[16:] = np.sum(np.abs(raw[:, 16:]) ** 2, axis=0)

    # gain law on the strongest chain, from the search gain
    strongest = np.max(np.mean(np.abs(raw[:, detected - 31:detected + 1]) ** 2, axis=1))
    gain = int(np.clip(64 + np.round(-20 - 10 * np.log10(strongest)), 0, 127))
    step = gain - 64
    assert step != 0

    # the restart after the gain step, and the sum it held without the sets in flight
    restart = detected + (3 if narrow else 6)
    end = restart - (1 if narrow else 2)
    held = products[max(end - 128, first_set + 16):end].sum()

    # falling edge on the refilled sums, ready after 8 products
    first = restart + 16 + 16
    level = sync.delay_correlation(raw, 32)[0][detected]
    fall = None
    for n in range(first + 7, detected + 320):
        lo = max(first, n - 31)
        if abs(products[lo:n + 1].sum()) / power[lo:n + 1].sum() < level / 2:
            fall = n
            break
    assert fall is not None
    span = products[max(first, fall - 16 - 127):fall - 15].sum()
    total = span + held * 10 ** (-step / 10)
    return round(np.angle(total) / (2 * np.pi * 16) * 2**24), span, held


@pytest.mark.parametrize("chains, narrow", [(2, 0), (4, 0), (4, 1)])
def test_timeout_cfo_follows_the_detector_span(chains, narrow):
    # The timeout records of the false trigger and the weak packet each follow a
    # packet's end, whose restart takes its first set 19 sets after the end.
    case = cases.build("order", 2, ["cfo=-80e3", f"n_rx={chains}", f"narrow={narrow}"])
    records = receive(case)
    assert [r.cause for r in records] == [0, 1, 0, 1, 0]
    scale = 2 if narrow else 1
    raw = sync.decimate(case.samples) if narrow else case.samples
    for packet, record in zip(records[0::2], records[1::2]):
        detected = record.detected // scale
        first_set = packet.end // scale + 19
        want, _, held = detector_coarse(raw, detected, narrow, first_set)
        assert held != 0
        assert record.cfo == want


def test_early_loss_cfo_keeps_the_sum_before_the_detection():
    # The signal vanishes 120 samples into the short training, so only a few
    # products follow the settled gain. The gain steps up by about 10 dB, and the
    # sum before the detection carries a tenth of their weight.
    case = cases.build("signal_loss", 1125, ["mcs=3", "length=300", "lost_at=120"])
    record = receive(case)[0]
    assert record.cause == rx.CAUSE_ACQ_TIMEOUT
    want, span, held = detector_coarse(case.samples, record.detected, False, 0)
    assert abs(held) > 0.1 * abs(span)
    assert record.cfo == want


def test_timeout_without_falling_edge_has_no_cfo():
    # A tone never falls, so its record has no estimate
    case = cases.build("tone", 5, ["cfo=50e3"])
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_ACQ_TIMEOUT, rx.CAUSE_NONE]
    assert records[0].cfo == 0


@pytest.mark.parametrize("field", ["header", "training"])
def test_preempted_before_payload_keeps_acquisition_cfo(field):
    rng = np.random.default_rng(41)
    link = channel.multipath(rng, 4, 1)
    offset = 30e3
    waves = [transmit(TxParams(length=100, mcs=2, nss=1, seed=0x21 + n), rng=rng) for n in range(2)]
    first = channel.propagate(waves[0][0], link, -30.0, offset, rng=rng)
    second = channel.propagate(waves[1][0], link, -20.0, offset, rng=rng)
    lead = 400
    arrival = lead + waves[0][1].offsets[field] + 20
    capture = np.zeros((4, arrival + second.shape[1] + lead), complex)
    channel.place(capture, first, lead)
    channel.place(capture, second, arrival)
    capture += channel.awgn(rng, 4, capture.shape[1], 1e-6)

    # In the header the close comes before the tracker reports the first header
    # symbol, in the training after it reported both
    first_record = rx.receive(capture, rx.RxConfig())[0]
    assert first_record.cause == rx.CAUSE_PREEMPTED
    assert abs(first_record.cfo - cases.record_cfo(offset, False)) <= cases.record_cfo(2e3, False)
    assert (first_record.sco == 0) == (field == "header")


@pytest.mark.parametrize("nss, delay, reported", [(1, 100, False), (1, 250, True),
                                                   (2, 60, False), (2, 300, True)])
def test_preempted_record_sinr_waits_for_the_detector(nss, delay, reported):
    # The first data symbol's mean SINR leaves the detector 308 + 48 N_ss cycles
    # after its window, 119 samples with one stream and 135 with two
    records, offsets = preempted_pair("data", delay, nss)
    first = records[0]
    assert first.hdr_crc_ok
    assert (first.end - (offsets["data"] + phy.SYM_LONG) >= (119, 135)[nss - 1]) == reported
    assert (min(first.sinr[:nss]) > 0) == reported
    assert first.sinr[nss:] == [0] * (4 - nss)


def test_signal_loss_record_keeps_the_figures_from_before_the_loss(monkeypatch):
    # The tracker's part of CFO, SCO and SLIPS comes from its last report before
    # the power fell below the loss level, not from the noise symbols after it
    reports = []
    track = rx._Packet.track

    def noting(self, window, pilot_bins, expected, waits=None):
        track(self, window, pilot_bins, expected, waits)
        reports.append((sum(self.spans[-1]) / 2,) + self.reports[-1][1:])

    monkeypatch.setattr(rx._Packet, "track", noting)
    case = cases.build("signal_loss", SEED, ["follow=0", "at=0.3"])
    record = receive(case)[0]
    assert record.cause == rx.CAUSE_SIGNAL_LOST
    cut = record.end - SUPERVISION.loss_time
    before = [report for report in reports if report[0] < cut + 1]
    after = [report for report in reports if cut < report[0] <= record.end]
    assert before and after
    _, _, rate, slips = before[-1]
    assert record.sco == int(np.clip(np.round(rate * 2**24), -32768, 32767))
    assert record.slips == -slips
    assert record.sco != int(np.round(after[-1][2] * 2**24))


def loss_record(settings, seed):
    case = cases.build("signal_loss", seed, settings)
    record = rx.receive(case.samples, cases._receiver_config(case, candidates=True))[0]
    assert record.cause == rx.CAUSE_SIGNAL_LOST
    return record


def test_signal_loss_in_the_header_comes_before_its_first_report():
    # Header symbol 0 waits for the fine boundary and the legacy estimate. Here
    # the loss run starts after the symbol's window end plus the 95-sample
    # budget, but before its earliest report, so the record has no tracked figures.
    record = loss_record(["mcs=2", "length=300", "snr=30", "channel=flat", "loss_time=1",
                          "lost_at=480", "rest=408", "n_rx=4", "streams=4"], 2015)
    t1 = record.acq.t1_start
    run_start = record.end - 16 + 1
    window_end = t1 + 2 * phy.FFT_SIZE + phy.SYM_LONG
    assert window_end + rx._samples_after(rx.TRACK_DELAY_CYCLES, 1) < run_start
    assert run_start < t1 + rx.REPORT_AFTER_T1[False][0]
    assert (record.sco, record.slips) == (0, 0) and record.alternates == []


def test_signal_loss_near_a_report_gives_both_candidates():
    # Narrow mode, and the loss run starts within a sample of data symbol 8's
    # report, so the record of either symbol is a candidate
    record = loss_record(["mcs=2", "length=300", "snr=34", "sco=40", "narrow=1",
                          "lost_at=1300", "phase=0", "n_rx=2", "streams=2"], 2224)
    assert len(record.alternates) == 1
    other = record.alternates[0]
    assert other.cause == record.cause and other.payload == record.payload
    assert other.end == record.end and other.detected == record.detected
    assert other.sco != record.sco
