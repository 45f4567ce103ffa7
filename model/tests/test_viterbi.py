import itertools

import numpy as np
import pytest

from dvr_model import phy, viterbi

RATES = ["1/2", "2/3", "3/4"]
PHY_RATE = {"1/2": (1, 2), "2/3": (2, 3), "3/4": (3, 4)}


# small local encoder for the exhaustive and hand-checked cases
def encode(bits):
    state = 0
    out = []
    for b in bits:
        reg = (int(b) << 6) | state
        out.append(bin(reg & 0o133).count("1") & 1)
        out.append(bin(reg & 0o171).count("1") & 1)
        state = (int(b) << 5) | (state >> 1)
    return np.array(out, dtype=np.int64)


def phy_coded(bits, rate):
    return phy.puncture(phy.conv_encode(bits), PHY_RATE[rate]).astype(np.int64)


def with_tail(rng, n):
    return np.r_[rng.integers(0, 2, n), np.zeros(6, dtype=np.int64)]


def hard_llrs(coded, level=8):
    return (2 * coded - 1) * level


def reference_decode(pairs, terminated, depth):
    """Scalar decoder written straight from the decoder rule."""
    n = len(pairs)
    neg = -(10**18)
    metric = [0] + [neg] * 63
    decisions, best = [], []
    for t in range(n):
        la, lb = pairs[t]
        new = [0] * 64
        dec = [0] * 64
        for nxt in range(64):
            bit = nxt >> 5
            cand = []
            for c in range(2):
                prev = ((nxt & 31) << 1) | c
                reg = (bit << 6) | prev
                a = bin(reg & 0o133).count("1") & 1
                b = bin(reg & 0o171).count("1") & 1
                cand.append(metric[prev] + (la if a else -la) + (lb if b else -lb))
            dec[nxt] = 1 if cand[1] > cand[0] else 0
            new[nxt] = max(cand)
        metric = new
        decisions.append(dec)
        best.append(max(range(64), key=lambda s: (metric[s], -s)))

    def walk(stop, state):
        bits = {}
        for t in range(stop, -1, -1):
            bits[t] = state >> 5
            state = ((state << 1) & 63) | decisions[t][state]
        return bits

    end = 0 if terminated else best[-1]
    final = walk(n - 1, end)
    if depth is None:
        return np.array([final[t] for t in range(n)])
    out = []
    for t in range(n):
        if t + depth < n - 1:
            out.append(walk(t + depth, best[t + depth])[t])
        else:
            out.append(final[t])
    return np.array(out)


def test_depuncture_patterns():
    llrs = np.arange(1, 13)
    np.testing.assert_array_equal(viterbi.depuncture(llrs, "1/2"), llrs.reshape(6, 2))
    np.testing.assert_array_equal(
        viterbi.depuncture(llrs[:9], "2/3"),
        [[1, 2], [3, 0], [4, 5], [6, 0], [7, 8], [9, 0]],
    )
    np.testing.assert_array_equal(
        viterbi.depuncture(llrs[:8], "3/4"),
        [[1, 2], [3, 0], [0, 4], [5, 6], [7, 0], [0, 8]],
    )
    for rate in RATES:
        values = np.arange(1, 25)
        np.testing.assert_array_equal(
            viterbi.depuncture(values, PHY_RATE[rate]).reshape(-1),
            phy.depuncture(values, PHY_RATE[rate]),
        )


@pytest.mark.parametrize("rate", RATES)
def test_noiseless_all_rates(rate):
    rng = np.random.default_rng(11)
    bits = with_tail(rng, 6 * 200)
    llrs = hard_llrs(phy_coded(bits, rate))
    out = viterbi.decode(viterbi.depuncture(llrs, rate))
    np.testing.assert_array_equal(out, bits)
    out = viterbi.decode(viterbi.depuncture(llrs, rate), traceback_depth=48)
    np.testing.assert_array_equal(out, bits)


def test_impulse_by_hand():
    # single 1 then zeros gives the generators: A = 1011011, B = 1111001
    coded = encode([1, 0, 0, 0, 0, 0, 0])
    np.testing.assert_array_equal(coded, [1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 1, 0, 1, 1])
    np.testing.assert_array_equal(phy.conv_encode([1, 0, 0, 0, 0, 0, 0]), coded)
    llrs = hard_llrs(coded, 1).reshape(-1, 2)
    np.testing.assert_array_equal(viterbi.decode(llrs), [1, 0, 0, 0, 0, 0, 0])

    # two wrong pairs are corrected
    llrs[1] = -llrs[1]
    llrs[4, 0] = -llrs[4, 0]
    np.testing.assert_array_equal(viterbi.decode(llrs), [1, 0, 0, 0, 0, 0, 0])


def test_ties_take_lower_state():
    # every compare ties on all-zero LLRs, so the lower predecessor wins everywhere
    zeros = np.zeros((20, 2), dtype=np.int64)
    np.testing.assert_array_equal(viterbi.decode(zeros), np.zeros(20))
    np.testing.assert_array_equal(viterbi.decode(zeros, terminated=False), np.zeros(20))
    np.testing.assert_array_equal(viterbi.decode(zeros, traceback_depth=4), np.zeros(20))


@pytest.mark.parametrize("terminated", [True, False])
def test_exhaustive_maximum_likelihood(terminated):
    rng = np.random.default_rng(5)
    n_info = 8
    for _ in range(5):
        pairs = rng.integers(-15, 16, size=(n_info + 6, 2))
        best, best_metric = None, None
        free = n_info if terminated else n_info + 6
        for cand in itertools.product([0, 1], repeat=free):
            bits = list(cand) + ([0] * 6 if terminated else [])
            signs = 2 * encode(bits).reshape(-1, 2) - 1
            metric = int((signs * pairs).sum())
            if best_metric is None or metric > best_metric:
                best, best_metric = bits, metric
        out = viterbi.decode(pairs, terminated=terminated)
        signs = 2 * encode(out).reshape(-1, 2) - 1
        assert int((signs * pairs).sum()) == best_metric
        if terminated:
            assert not out[-6:].any()


@pytest.mark.parametrize("terminated", [True, False])
def test_matches_scalar_reference(terminated):
    rng = np.random.default_rng(7)
    bits = with_tail(rng, 70)
    llrs = np.clip(np.round(hard_llrs(encode(bits), 4) + rng.normal(0, 5, 2 * bits.size)), -15, 15)
    pairs = llrs.astype(np.int64).reshape(-1, 2)
    for depth in [None, 5, 12, 30]:
        want = reference_decode(pairs.tolist(), terminated, depth)
        got = viterbi.decode(pairs, terminated=terminated, traceback_depth=depth)
        np.testing.assert_array_equal(got, want)


def test_integer_metrics():
    rng = np.random.default_rng(3)
    pairs = rng.integers(-15, 16, size=(40, 2))
    _, _, metric = viterbi._forward(pairs)
    assert metric.dtype == np.int64


@pytest.mark.parametrize("rate", RATES)
def test_corrects_errors_at_moderate_noise(rate):
    rng = np.random.default_rng(21)
    bits = with_tail(rng, 6 * 400)
    symbols = 2.0 * phy_coded(bits, rate) - 1
    noise_std = {"1/2": 0.6, "2/3": 0.48, "3/4": 0.42}[rate]
    received = symbols + rng.normal(0, noise_std, symbols.size)
    raw_errors = int(((received > 0) != (symbols > 0)).sum())
    assert raw_errors > 20
    out = viterbi.decode(viterbi.depuncture(received, rate))
    assert int((out != bits).sum()) == 0


@pytest.mark.parametrize("rate", RATES)
def test_sliding_window_matches_full_traceback(rate):
    rng = np.random.default_rng(31)
    bits = with_tail(rng, 6 * 500)
    symbols = 2.0 * phy_coded(bits, rate) - 1
    received = symbols + rng.normal(0, 0.35, symbols.size)
    llrs = np.clip(np.round(received * 6), -15, 15).astype(np.int64)
    pairs = viterbi.depuncture(llrs, rate)
    full = viterbi.decode(pairs)
    windowed = viterbi.decode(pairs, traceback_depth=96)
    np.testing.assert_array_equal(windowed, full)
    np.testing.assert_array_equal(full, bits)
