import dataclasses

import numpy as np
import pytest

from dvr_model import cases, rx, sync

CFG = sync.SyncConfig()
NO_MARGIN = dataclasses.replace(CFG, tie_margin=0.0, tie_margin_pair=0.0, tie_margin_peak=0.0)


def anchor(window, cfg=CFG):
    return sync.place_paths(window, sync.path_tests(window, cfg), cfg)[0]


# Outputs of the best window, the model's and the design's, from top-level runs
SHORT_GUARD_MODEL = np.array([768, 1228, 2463, 754, 388, 242, 544, 232, 420, 369, 895, 326, 372,
                              283, 390, 339], float)
SHORT_GUARD_DESIGN = SHORT_GUARD_MODEL.copy()
SHORT_GUARD_DESIGN[1] = 1250
DISABLE_MODEL = np.array([282, 161, 314, 431, 314, 533, 735, 950, 491, 332, 230, 44, 212, 292,
                          275, 244], float)


def test_clean_window_is_not_tied():
    window = np.full(16, 150.0)
    window[5] = 2048
    window[6] = 400
    assert sync.tie_shifts(window, CFG) == ()


def test_first_path_on_its_threshold():
    # 1,228 against a threshold of 1,231.5 in the model, 1,250 in the design
    assert anchor(SHORT_GUARD_DESIGN) - anchor(SHORT_GUARD_MODEL) == -1
    assert sync.tie_shifts(SHORT_GUARD_MODEL, CFG) == (-1,)
    assert sync.tie_shifts(SHORT_GUARD_MODEL, NO_MARGIN) == ()


def test_last_pair_on_its_threshold():
    # The pair at 8 sums to 823 against 842.5, so the design may take it
    tests = sync.path_tests(DISABLE_MODEL, CFG)
    assert tests["pair"][8] / 16 == -19.5
    assert 1 in sync.tie_shifts(DISABLE_MODEL, CFG)


def test_peak_between_two_outputs():
    # Outputs 11 and 13 lie 9 apart, and with 13 as the peak the first path
    # may start 5 positions ahead of it instead of 4 ahead of 11
    window = np.array([401, 258, 382, 400, 453, 503, 474, 1031, 694, 1268, 490, 1363, 977, 1354,
                       699, 499], float)
    seen = window.copy()
    seen[11], seen[13] = 1354, 1370
    move = anchor(seen) - anchor(window)
    assert move != 0
    assert move in sync.tie_shifts(window, CFG)


def test_tests_beyond_the_margin_do_not_tie():
    window = SHORT_GUARD_MODEL.copy()
    window[1] = 1231.5 - CFG.tie_margin - 1
    assert sync.tie_shifts(window, CFG) == ()
    window[1] = 1231.5 - CFG.tie_margin + 1
    assert sync.tie_shifts(window, CFG) == (-1,)


def test_reversed_peak_test_moves_the_peak():
    tests = sync.path_tests(DISABLE_MODEL, CFG)
    turned = sync.reverse_tests(tests, [("peak", 6)], CFG)
    assert list(np.flatnonzero(turned["peak"] >= 0)) == [6]
    assert list(np.flatnonzero(tests["peak"] >= 0)) == [7]


def short_guard_capture():
    """The narrow-mode MCS 7 packet of short_guard, large build, on the second half-band phase."""
    settings = ["mcs=7", "length=200", "sgi=1", "narrow=1", "nss=1", "phase=1", "n_rx=4",
                "streams=4"]
    return cases.build("single", 704, settings)


def receive(case, acquisition=CFG, candidates=True):
    cfg = rx.RxConfig(n_chains=case.n_chains, n_streams=case.n_streams,
                      chain_mask=case.chain_mask, narrow=case.narrow, phase=case.phase,
                      acquisition=acquisition, candidates=candidates)
    return rx.receive(case.samples, cfg)


def test_receiver_gives_the_record_of_the_other_candidate():
    case = short_guard_capture()
    records = receive(case)
    assert [r.cause for r in records] == [rx.CAUSE_NONE]
    own = records[0]
    assert len(own.alternates) == 1
    other = own.alternates[0]
    assert other.acq.t1_start == own.acq.t1_start - 1
    assert other.acq.ties == ()

    # Both decode the packet, and the boundary moves the short packet's SCO
    payload = case.sent[0].info.payload
    assert own.payload == payload and other.payload == payload
    assert other.cause == rx.CAUSE_NONE and other.start == own.start - 2
    assert abs(other.sco - own.sco) > 33

    # Without the margin, or without asking for candidates, there is one record, the rule's own
    for plain in (receive(case, NO_MARGIN), receive(case, candidates=False)):
        assert plain[0].alternates == []
        assert plain[0].sco == own.sco and plain[0].acq.t1_start == own.acq.t1_start


def test_forced_boundary_takes_the_fine_estimate_there():
    case = short_guard_capture()
    own = receive(case)[0]
    other = own.alternates[0]
    assert other.acq.coarse_cfo == own.acq.coarse_cfo
    assert other.acq.fine_cfo != own.acq.fine_cfo
    assert other.acq.fine_cfo == pytest.approx(own.acq.fine_cfo, abs=2e-5)


def test_expected_records_carry_the_candidates():
    case = short_guard_capture()
    assert cases.expected_from_receiver(case)[0].alternates == []
    expected = cases.expected_from_receiver(case, candidates=True)
    assert len(expected) == 1 and len(expected[0].alternates) == 1
    other = expected[0].alternates[0]
    assert other.alternates == []
    assert other.start == expected[0].start and other.fields == expected[0].fields
    assert other.payload == expected[0].payload


def test_two_tests_moving_together():
    # Pairs 5 and 6 both lie within the margin, and only reversing both takes
    # the last path back to pair 4
    window = np.array([845, 443, 362, 257, 849, 292, 368, 283, 81, 173, 166, 273, 245, 160, 346,
                       294], float)
    seen = np.array([839, 465, 362, 251, 833, 298, 352, 289, 65, 151, 188, 267, 266, 138, 324,
                     288], float)
    move = anchor(seen) - anchor(window)
    assert move == -2
    assert move in sync.tie_shifts(window, CFG)
