"""Soft-input Viterbi decoder for the K = 7 (133, 171) code."""

import numpy as np

N_STATES = 64
G0 = 0o133
G1 = 0o171

# puncture masks per period, A then B per input bit (1 = sent)
PUNCTURE = {
    "1/2": np.array([[1, 1]], dtype=bool),
    "2/3": np.array([[1, 1], [1, 0]], dtype=bool),
    "3/4": np.array([[1, 1], [1, 0], [0, 1]], dtype=bool),
}


def _parity(x):
    return bin(x).count("1") & 1


def _trellis():
    # state' = (bit << 5) | (state >> 1), predecessors 2*(s' & 31) and that plus one
    pred = np.zeros((2, N_STATES), dtype=np.int64)
    sign_a = np.zeros((2, N_STATES), dtype=np.int64)
    sign_b = np.zeros((2, N_STATES), dtype=np.int64)
    for nxt in range(N_STATES):
        bit = nxt >> 5
        for c in range(2):
            prev = ((nxt & 31) << 1) | c
            reg = (bit << 6) | prev
            pred[c, nxt] = prev
            sign_a[c, nxt] = 1 if _parity(reg & G0) else -1
            sign_b[c, nxt] = 1 if _parity(reg & G1) else -1
    return pred, sign_a, sign_b


_PRED, _SIGN_A, _SIGN_B = _trellis()


def depuncture(llrs, rate):
    """Spread received LLRs over (A, B) pairs, zero where punctured."""
    if not isinstance(rate, str):
        rate = "%d/%d" % tuple(rate)
    mask = PUNCTURE[rate]
    period, per_period = mask.shape[0], int(mask.sum())
    llrs = np.asarray(llrs)
    if llrs.size % per_period:
        raise ValueError("LLR count %d does not fill whole puncture periods" % llrs.size)
    n_periods = llrs.size // per_period
    out = np.zeros((n_periods * period, 2), dtype=llrs.dtype)
    full = np.tile(mask, (n_periods, 1))
    out[full] = llrs
    return out


def _forward(pairs):
    n = pairs.shape[0]
    integer = np.issubdtype(pairs.dtype, np.integer)
    if integer:
        pairs = pairs.astype(np.int64)
        # unreachable start states sit far below any reachable metric
        metric = np.full(N_STATES, -(1 << 50), dtype=np.int64)
        metric[0] = 0
    else:
        pairs = pairs.astype(np.float64)
        metric = np.full(N_STATES, -np.inf)
        metric[0] = 0.0
    decisions = np.zeros((n, N_STATES), dtype=np.uint8)
    best = np.zeros(n, dtype=np.int64)
    pred0, pred1 = _PRED[0], _PRED[1]
    sa0, sa1, sb0, sb1 = _SIGN_A[0], _SIGN_A[1], _SIGN_B[0], _SIGN_B[1]
    for t in range(n):
        la, lb = pairs[t, 0], pairs[t, 1]
        m0 = metric[pred0] + sa0 * la + sb0 * lb
        m1 = metric[pred1] + sa1 * la + sb1 * lb
        take1 = m1 > m0
        metric = np.where(take1, m1, m0)
        decisions[t] = take1
        best[t] = int(np.argmax(metric))
    return decisions, best, metric


def _traceback(decisions, stop, state, steps):
    """Walk back from the state at step `stop`; bits[i] is the input of step stop - i."""
    bits = np.zeros(steps, dtype=np.uint8)
    for i in range(steps):
        t = stop - i
        bits[i] = state >> 5
        state = ((state << 1) & 63) | int(decisions[t, state])
    return bits


def decode(pairs, terminated=True, traceback_depth=None):
    """Return the decoded input bit of every trellis step (tail steps included)."""
    pairs = np.asarray(pairs)
    if pairs.ndim != 2 or pairs.shape[1] != 2:
        raise ValueError("pairs must be an (n, 2) array")
    n = pairs.shape[0]
    if n == 0:
        return np.zeros(0, dtype=np.uint8)
    decisions, best, _ = _forward(pairs)
    end_state = 0 if terminated else int(best[-1])

    depth = traceback_depth
    if depth is None or depth >= n - 1:
        return _traceback(decisions, n - 1, end_state, n)[::-1].copy()

    # sliding window: bit t comes from a depth-D traceback started at step t + D
    out = np.zeros(n, dtype=np.uint8)
    starts = np.arange(depth, n - 1)
    states = best[starts].copy()
    for d in range(depth):
        states = ((states << 1) & 63) | decisions[starts - d, states]
    out[: n - 1 - depth] = states >> 5
    tail = _traceback(decisions, n - 1, end_state, depth + 1)
    out[n - 1 - depth:] = tail[::-1]
    return out
