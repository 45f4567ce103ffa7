#!/usr/bin/env python3
"""Front-end stimulus and expected outputs, from an integer model of the documented rules."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))

from dvr_model import cases  # noqa: E402

FULL_SCALE = 2048
CODE_MIN = -2048
CODE_MAX = 2047
FREQ_W = 24
DC_SHIFT = 7
DC_FRAC = 12
HB_TAPS = 39
HB_FRAC = 16
SINE_AMPLITUDE = 32767
NCO_INDEX_W = 10
ROT_SHIFT = 15
FS = 20e6
LATENCY_MAX = 30
MARK_PERIOD = 160
REWIND_DELAY = 120
LEARN_DONE = 1 << (DC_SHIFT - 1)
LEVEL_BLOCK = 16
LEVEL_MIN = 8 * LEVEL_BLOCK
RELEARN_START = 3000
RELEARN_SETTLE = 16
RELEARN_CHECK = 100
OFFSET_STEP = 200
START_COUNT = 1200
START_NOISE = 4.0
MODE_COUNT = 1500
BODY_COUNT = 1800
BODY_NOISE = 200.0
# Transceiver offsets per chain and rail, in LSB
OFFSETS = np.array([[150, -120], [-90, 80], [60, 40], [-200, 100]])
# body_mask: body start, mask change and body end, the detector's hold after the
# body and the detection after it, in sets
MASK_BODY = (300, 500, 900)
MASK_TAIL = 80
MASK_DETECT = 300
LATE_COUNT = 4200


def adc(x):
    """Transceiver codes at gain 64, halves away from zero."""
    def one(v):
        return np.clip(np.sign(v) * np.floor(np.abs(v) * FULL_SCALE + 0.5), CODE_MIN, CODE_MAX)
    return one(x.real).astype(np.int64), one(x.imag).astype(np.int64)


def halfband_taps():
    """The integer taps of the decimator, read from the generated coefficient table."""
    text = (ROOT / "rtl" / "dvr_fe_halfband_coef.sv").read_text()
    values = {}
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("3'd"):
            slot = int(line[3:line.index(":")])
        elif line.startswith(("coef_a =", "coef_b =")) and "'sd" in line:
            literal = line.split("=")[1].strip().rstrip(";")
            value = int(literal.split("'sd")[1]) * (-1 if literal.startswith("-") else 1)
            values[slot + (5 if line.startswith("coef_b") else 0)] = value
    pairs = [values[j] for j in range(len(values))]
    centre = HB_TAPS // 2
    taps = np.zeros(HB_TAPS, dtype=np.int64)
    taps[centre] = 1 << (HB_FRAC - 1)
    for j, c in enumerate(pairs):
        taps[centre + 2 * j + 1] = c
        taps[centre - 2 * j - 1] = c
    return taps


# Integer model of the front end

def take_sets(valid, data_i, data_q, mask, chains):
    """Strobe rule: returns set values (sets x chains x 2), strobe cycles and drop count."""
    reference = (mask & -mask).bit_length() - 1
    held = np.zeros((chains, 2), dtype=np.int64)
    since = 3
    pending = None
    sets, cycles = [], []
    drops = 0
    for t in range(valid.shape[0]):
        latest = held.copy()
        for c in range(chains):
            if valid[t] >> c & 1:
                latest[c] = (data_i[t, c], data_q[t, c])
        if pending is not None:
            values = np.zeros((chains, 2), dtype=np.int64)
            for c in range(chains):
                if mask >> c & 1:
                    values[c] = latest[c]
            sets.append(values)
            cycles.append(pending)
            pending = None
        if valid[t] >> reference & 1:
            if since >= 3:
                pending = t
                since = 1
            else:
                drops += 1
                since = min(since + 1, 3)
        else:
            since = min(since + 1, 3)
        held = latest
    return np.array(sets).reshape(-1, chains, 2), np.array(cycles, dtype=np.int64), drops


class DcState:
    """DC estimates of every chain and the shared snapshot period count. A
    chain is cleared while its mask bit is off and starts afresh when it is
    enabled again. The unit's enable does not clear it. Each chain also keeps
    the level watch that runs from a clear, relearn or restart of the unit to
    the next rewind."""

    def __init__(self, chains):
        self.acc = np.zeros((chains, 2), dtype=np.int64)
        self.newer = np.zeros_like(self.acc)
        self.older = np.zeros_like(self.acc)
        self.learned = np.zeros(chains, dtype=np.int64)
        self.fresh = np.ones(chains, dtype=bool)
        self.stale = np.ones(chains, dtype=bool)
        self.count = 0
        self.watching = np.ones(chains, dtype=bool)
        self.block_count = np.zeros(chains, dtype=np.int64)
        self.block_sum = np.zeros(chains, dtype=np.int64)
        self.block_peak = np.zeros(chains, dtype=np.int64)
        self.block_learned = np.ones(chains, dtype=bool)
        self.last = np.zeros((chains, 2), dtype=np.int64)
        self.restarts = []

    def watch(self, c, keep=False):
        if not (keep and self.watching[c]):
            self.block_peak[c] = 0
        self.watching[c] = True
        self.block_count[c] = 0
        self.block_sum[c] = 0
        self.block_learned[c] = True

    def clear(self, c):
        self.acc[c] = 0
        self.newer[c] = 0
        self.older[c] = 0
        self.learned[c] = 0
        self.fresh[c] = True
        self.stale[c] = True
        self.watch(c)

    def level_gone(self, c, value, learns):
        """Takes the level of a set after the start, |I| + |Q| of its step from
        the set before, and tells whether its block ends below an eighth of the
        largest block since the start, with that one at 8 LSB a set or more.
        Only a block whose sets all updated the estimate raises the largest."""
        if not self.watching[c] or self.learned[c] == 0:
            return False
        step = np.abs(value - self.last[c])
        total = int(self.block_sum[c] + step[0] + step[1])
        learned = self.block_learned[c] and learns
        if self.block_count[c] < LEVEL_BLOCK - 1:
            self.block_sum[c] = total
            self.block_count[c] += 1
            self.block_learned[c] = learned
            return False
        if self.block_peak[c] >= LEVEL_MIN and 8 * total < self.block_peak[c]:
            return True
        if learned:
            self.block_peak[c] = max(self.block_peak[c], total)
        self.block_sum[c] = 0
        self.block_count[c] = 0
        self.block_learned[c] = True
        return False


def remove_dc(sets, holds, looses, rewinds, relearns, raises, joints, narrow, mask, state):
    """DC removal with snapshots every STF_LEN unheld sets (twice that in narrow
    mode). After a clear or a relearn the k-th unheld set steps by
    2^-bitlength(k), up to the full shift, and the snapshots are stale until
    the 64th, when both take the estimate. A cleared chain is fresh until then.
    Marks and rewinds pass a stale chain by, and a relearn in the cycle of a
    rewind (joints) drops the rewind. A rewind after set n returns every other
    estimate to its older snapshot and ends every watch. While an enabled chain
    is fresh, the settled ones at the full shift hold, and a loose hold does not
    hold a stale chain. The set that a start begins with leaves as 0. A chain
    whose learned level falls 18 dB clears itself, also while it holds. A
    restart of the unit and a relearn that raises the gain keep the level seen
    before them."""
    chains = sets.shape[1]
    state.count = 0
    for c in range(chains):
        if not mask >> c & 1:
            state.clear(c)
        else:
            state.watch(c, keep=True)
    period = MARK_PERIOD * (2 if narrow else 1)
    out = np.zeros_like(sets)
    for n in range(sets.shape[0]):
        if relearns[n]:
            state.learned[:] = 0
            state.stale[:] = True
            state.count = 0
            for c in range(chains):
                state.watch(c, keep=raises[n])
        estimate = (state.acc + (1 << (DC_FRAC - 1))) >> DC_FRAC
        out[n] = np.clip(sets[n] - estimate, CODE_MIN, CODE_MAX)
        was_stale = state.stale.copy()
        starting = any(mask >> c & 1 and state.fresh[c] for c in range(chains))
        mark = not holds[n] and state.count == period - 1
        if not holds[n]:
            state.count = 0 if mark else state.count + 1
        for c in range(chains):
            if not mask >> c & 1:
                continue
            if mark and not state.stale[c]:
                state.older[c] = state.newer[c]
                state.newer[c] = state.acc[c]
            held = holds[n] and not (looses[n] and state.stale[c])
            learns = not held and not (starting and not state.fresh[c]
                                       and state.learned[c] == LEARN_DONE)
            if state.level_gone(c, sets[n, c], learns):
                state.clear(c)
                state.restarts.append(n)
                continue
            if not learns:
                continue
            if state.learned[c] == 0:
                out[n, c] = 0
            shift = min(DC_SHIFT, int(state.learned[c]).bit_length())
            state.acc[c] = state.acc[c] + (((sets[n, c] << DC_FRAC) - state.acc[c]) >> shift)
            state.learned[c] = min(state.learned[c] + 1, LEARN_DONE)
            if state.stale[c] and state.learned[c] == LEARN_DONE:
                state.newer[c] = state.acc[c]
                state.older[c] = state.acc[c]
                state.stale[c] = False
                state.fresh[c] = False
        state.last[:] = sets[n]
        if rewinds[n] and not joints[n]:
            state.count = 0
            for c in range(chains):
                if not mask >> c & 1:
                    continue
                if not was_stale[c]:
                    state.acc[c] = state.older[c]
                    state.newer[c] = state.older[c]
                state.watching[c] = False
    return out


def decimate(sets):
    taps = halfband_taps()
    n_out = sets.shape[0] // 2
    padded = np.concatenate([np.zeros((HB_TAPS - 1,) + sets.shape[1:], dtype=np.int64), sets])
    out = np.zeros((n_out,) + sets.shape[1:], dtype=np.int64)
    for o in range(n_out):
        newest = 2 * o + 1 + HB_TAPS - 1
        window = padded[newest - HB_TAPS + 1:newest + 1][::-1]
        acc = np.tensordot(taps, window, axes=(0, 0))
        out[o] = np.clip((acc + (1 << (HB_FRAC - 1))) >> HB_FRAC, CODE_MIN, CODE_MAX)
    return out


def nco_phases(count, events):
    freq = 0
    phase = 0
    phases = np.zeros(count, dtype=np.int64)
    for k in range(count):
        for kind, at, value in events:
            if at == k and kind == "freq":
                freq = value
            if at == k and kind in ("reset", "restart"):
                phase = 0
        for kind, at, value in events:
            if at == k and kind == "jump":
                phase = (phase + value) % (1 << FREQ_W)
        phases[k] = phase
        phase = (phase + freq) % (1 << FREQ_W)
    return phases


def derotate(raw, phases):
    shift = FREQ_W - NCO_INDEX_W
    index = ((phases + (1 << (shift - 1))) >> shift) % (1 << NCO_INDEX_W)
    angle = 2 * np.pi * index / (1 << NCO_INDEX_W)
    cos = np.round(SINE_AMPLITUDE * np.cos(angle)).astype(np.int64)[:, None]
    sin = np.round(SINE_AMPLITUDE * np.sin(angle)).astype(np.int64)[:, None]
    re, im = raw[..., 0], raw[..., 1]
    half = 1 << (ROT_SHIFT - 1)
    out = np.zeros_like(raw)
    out[..., 0] = np.clip((re * cos + im * sin + half) >> ROT_SHIFT, CODE_MIN, CODE_MAX)
    out[..., 1] = np.clip((im * cos - re * sin + half) >> ROT_SHIFT, CODE_MIN, CODE_MAX)
    return out


def apply_slips(rot, slips):
    out, source = [], []
    commands = dict((k, kind) for kind, k in slips)
    for k in range(rot.shape[0]):
        kind = commands.get(k)
        if kind == "drop":
            continue
        out.append(rot[k])
        source.append(k)
        if kind == "insert":
            out.append(rot[k])
            source.append(k)
    return np.array(out).reshape(-1, *rot.shape[1:]), np.array(source, dtype=np.int64)


# Stimulus building blocks

def regular_valid(count, spacing, chains, lead=12):
    valid = np.zeros(lead + count * spacing + 60, dtype=np.int64)
    valid[lead:lead + count * spacing:spacing] = (1 << chains) - 1
    return valid


def codes_on_strobes(valid, wave_i, wave_q):
    """Place sample n of each chain on the chain's n-th strobe and hold it between strobes."""
    cycles, chains = valid.shape[0], wave_i.shape[1]
    data_i = np.zeros((cycles, chains), dtype=np.int64)
    data_q = np.zeros((cycles, chains), dtype=np.int64)
    for c in range(chains):
        n = -1
        for t in range(cycles):
            if valid[t] >> c & 1:
                n = min(n + 1, wave_i.shape[0] - 1)
            if n >= 0:
                data_i[t, c] = wave_i[n, c]
                data_q[t, c] = wave_q[n, c]
    return data_i, data_q


def freq_word(hz, fs):
    return int(round(hz / fs * (1 << FREQ_W)))


def case_dc(rng, chains, narrow):
    built = cases.build("single", 11, [f"n_rx={chains}", "level=-20", "snr=30", "gap=2400",
                                       f"narrow={int(narrow)}", "cfo=40e3"])
    wave = built.samples.T
    start = built.sent[0].start
    end = start + built.sent[0].info.n_samples
    offsets = OFFSETS[:chains]
    # The offsets step on after the fast start, which the full-shift loop then follows
    step = (np.arange(wave.shape[0]) >= OFFSET_STEP)[:, None]
    wave_i, wave_q = adc(wave + step * (offsets[:, 0] + 1j * offsets[:, 1]) / FULL_SCALE)
    valid = regular_valid(wave.shape[0], 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(wave.shape[0], dtype=bool)
    hold_sets[start:end] = True
    nco = [("freq", 0, -freq_word(40e3, FS / (2 if narrow else 1)))]
    # The settling figures need the set inputs, so they are measured at 20 MS/s only
    measure = [] if narrow else [f"dc_window {start} {end}"]
    for c in range(chains if not narrow else 0):
        for rail in range(2):
            level = abs(int(offsets[c, rail]))
            # a residual of 2 LSB after rounding is an estimate error below 2.5
            settle = int(np.ceil(np.log(2.5 / level) / np.log(1 - 2.0 ** -DC_SHIFT)))
            measure.append(f"dc_settle {c} {rail} {offsets[c, rail]} {settle} {OFFSET_STEP}")
    return valid, data_i, data_q, hold_sets, nco, [], measure


def case_rewind(rng, chains, narrow):
    # Hold from a detection late in the short training, with a rewind, so the
    # estimate learned on the short training is replaced by the one before it
    valid, data_i, data_q, hold_sets, nco, slips, measure = case_dc(rng, chains, narrow)
    start = int(np.argmax(hold_sets))
    detect = REWIND_DELAY * (2 if narrow else 1)
    hold_sets[start:start + detect] = False
    measure = [line for line in measure if not line.startswith("dc_window ")]
    if not narrow:
        end = start + int(np.sum(hold_sets))
        measure.insert(0, f"dc_window {start} {end} {start + detect}")
    measure.append(f"rewind {start + detect - 1}")
    return valid, data_i, data_q, hold_sets, nco, slips, measure


def case_relearn(rng, chains, narrow):
    # Strong noise with one set of offsets, then a 20 dB gain step whose
    # settling is held, with other offsets, as a transceiver whose offset moves
    # with the gain. The relearn at the step must find the new offsets well
    # before the full-shift loop would forget the old estimate.
    count = 4500
    sigma = np.where(np.arange(count) < RELEARN_START, 400.0, 10.0)[:, None]
    noise = rng.normal(size=(count, chains)) + 1j * rng.normal(size=(count, chains))
    before = OFFSETS[:chains]
    after = np.array([[-40, 70], [110, -30], [-80, -60], [30, 120]])[:chains]
    offsets = np.where(np.arange(count)[:, None, None] < RELEARN_START, before, after)
    wave = (sigma * noise + offsets[..., 0] + 1j * offsets[..., 1]) / FULL_SCALE
    wave_i, wave_q = adc(wave)
    valid = regular_valid(count, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(count, dtype=bool)
    hold_sets[RELEARN_START:RELEARN_START + RELEARN_SETTLE] = True
    measure = [f"relearn {RELEARN_START}"]
    first = RELEARN_START + RELEARN_SETTLE + RELEARN_CHECK
    for c in range(chains if not narrow else 0):
        for rail in range(2):
            measure.append(f"dc_track {c} {rail} {after[c, rail]} {first} {count}")
    return valid, data_i, data_q, hold_sets, [], [], measure


def offset_noise(rng, count, chains, offsets):
    noise = START_NOISE * (rng.normal(size=(count, chains)) + 1j * rng.normal(size=(count, chains)))
    return adc((noise + offsets[:, 0] + 1j * offsets[:, 1]) / FULL_SCALE)


def case_startup(rng, chains, narrow):
    # Static offsets and noise from the enable on. The fast start must leave
    # the estimate of a 64-set mean, and the unit settled from there.
    offsets = OFFSETS[:chains]
    wave_i, wave_q = offset_noise(rng, START_COUNT, chains, offsets)
    valid = regular_valid(START_COUNT, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    first = LEARN_DONE
    last = START_COUNT // (2 if narrow else 1) - 1
    measure = [] if narrow else [f"settled {LEARN_DONE}"]
    measure += dc_start(offsets, first, last)
    return valid, data_i, data_q, np.zeros(START_COUNT, bool), [], [], measure


def case_mode(rng, chains, narrow):
    # Narrow mode until the estimates have converged, then normal mode from
    # an idle gap. The estimates must hold across the change, so the first
    # normal-mode sets are as clean as the last narrow ones.
    offsets = OFFSETS[:chains]
    wave_i, wave_q = offset_noise(rng, 2 * MODE_COUNT, chains, offsets)
    first = regular_valid(MODE_COUNT, 3, chains)
    second = regular_valid(MODE_COUNT, 3, chains, lead=20)
    valid = np.concatenate([first, second])
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    change = first.shape[0]
    start = MODE_COUNT // 2
    measure = [f"mode_change {change} 0"]
    measure += dc_start(offsets, start, start + MODE_COUNT - 1)
    return valid, data_i, data_q, np.zeros(2 * MODE_COUNT, bool), [], [], measure


def dc_start(offsets, first, last):
    """Checks of every chain's and rail's estimate against its offset over sets first to last."""
    return [f"dc_start {c} {rail} {offsets[c, rail]} {first} {last}"
            for c in range(offsets.shape[0]) for rail in range(2)]


def body_noise(rng, count, chains, offsets, body):
    """Static offsets and noise, with a strong noise-like packet body over the sets in body."""
    sigma = np.where((np.arange(count) >= body[0]) & (np.arange(count) < body[1]), BODY_NOISE,
                     START_NOISE)[:, None]
    noise = sigma * (rng.normal(size=(count, chains)) + 1j * rng.normal(size=(count, chains)))
    return adc((noise + offsets[:, 0] + 1j * offsets[:, 1]) / FULL_SCALE)


def case_body(rng, chains, narrow):
    # The enable after reset comes in the body of a packet that nobody follows,
    # so the fast start learns it. A detection 300 sets after the body rewinds
    # every estimate and holds it, and the offsets must be those of the noise.
    offsets = OFFSETS[:chains]
    end = 500
    detect = end + 300
    wave_i, wave_q = body_noise(rng, BODY_COUNT, chains, offsets, (0, end))
    valid = regular_valid(BODY_COUNT, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(BODY_COUNT, bool)
    hold_sets[detect:] = True
    measure = [f"rewind {detect - 1}"]
    measure += dc_start(offsets, detect, BODY_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_body_mask(rng, chains, narrow):
    # The last chain is enabled in the body of a packet that the receiver
    # followed until the mask change closed it. The other chains hold through
    # the new chain's fast start, and the detector's tail of an unknown packet
    # holds them all from its end until 80 sets after the body. A detection
    # 300 sets later rewinds and holds, and the offsets must be those of the
    # noise on every chain.
    offsets = OFFSETS[:chains]
    start, change, end = MASK_BODY
    detect = end + MASK_DETECT
    wave_i, wave_q = body_noise(rng, BODY_COUNT, chains, offsets, (start, end))
    first = regular_valid(change, 3, chains)
    second = regular_valid(BODY_COUNT - change, 3, chains, lead=20)
    valid = np.concatenate([first, second])
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(BODY_COUNT, bool)
    hold_sets[start:change] = True
    hold_sets[change + LEARN_DONE:end + MASK_TAIL] = True
    hold_sets[detect:] = True
    full = (1 << chains) - 1
    measure = [f"mask {full >> 1}", f"mask_change {first.shape[0]} {full}", f"rewind {detect - 1}"]
    measure += dc_start(offsets, detect, BODY_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_body_hold(rng, chains, narrow):
    # The body_mask run, checked from 32 sets after the hold. The new chain
    # learned the body in its fast start, and the body ends while the tail
    # holds it, so the fall must clear it during the hold. Otherwise its
    # residual is still there when the tail ends and qualifies a plateau.
    valid, data_i, data_q, hold_sets, nco, slips, measure = case_body_mask(rng, chains, narrow)
    end = MASK_BODY[2]
    measure += dc_start(OFFSETS[:chains], end + MASK_TAIL + 32, end + MASK_DETECT)
    return valid, data_i, data_q, hold_sets, nco, slips, measure


def case_enable_body(rng, chains, narrow):
    # A detection at set 300 rewinds the estimates, which ends their level
    # watch, and no gain change follows. The unit is then disabled and enabled
    # again in the body of a packet that nobody follows, so the settled
    # estimates learn the body at the full shift. They must be clean again 64
    # sets after the body, before the detector could take their residual for a
    # plateau, and a detection 300 sets after the body rewinds and holds.
    offsets = OFFSETS[:chains]
    packet, off, end = 300, 600, 1100
    detect = end + 300
    wave_i, wave_q = body_noise(rng, BODY_COUNT, chains, offsets, (off, end))
    first = regular_valid(off, 3, chains)
    second = regular_valid(BODY_COUNT - off, 3, chains, lead=200)
    valid = np.concatenate([first, second])
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(BODY_COUNT, bool)
    hold_sets[packet:packet + 100] = True
    hold_sets[detect:] = True
    measure = [f"rewind {packet - 1}", f"disable {first.shape[0]} {first.shape[0] + 150}",
               f"rewind {detect - 1}"]
    measure += dc_start(offsets, end + LEARN_DONE, detect)
    measure += dc_start(offsets, detect, BODY_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_relearn_body(rng, chains, narrow):
    # The body of a packet that nobody follows pushes the gain down 20 sets in,
    # and the gain rises again 4 sets after the body. Both changes relearn, and
    # the rise must keep the level seen in the body, so that the watch still
    # sees the fall and clears the snapshots taken during the body. A detection
    # 300 sets after the body rewinds and holds.
    offsets = OFFSETS[:chains]
    start, end = 300, 1100
    down, rise = start + 20, end + 4
    detect = end + 300
    wave_i, wave_q = body_noise(rng, BODY_COUNT, chains, offsets, (start, end))
    valid = regular_valid(BODY_COUNT, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(BODY_COUNT, bool)
    hold_sets[down:down + RELEARN_SETTLE] = True
    hold_sets[rise:rise + RELEARN_SETTLE] = True
    hold_sets[detect:] = True
    measure = [f"relearn {down}", f"raise {rise}", f"rewind {detect - 1}"]
    measure += dc_start(offsets, detect, BODY_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def offset_change(rng, count, chains, change):
    """Noise with the offsets of OFFSETS, and from set change on those of a
    transceiver whose offset has moved with the gain."""
    before = OFFSETS[:chains]
    after = np.array([[-40, 70], [110, -30], [-80, -60], [30, 120]])[:chains]
    offsets = np.where(np.arange(count)[:, None, None] < change, before, after)
    noise = START_NOISE * (rng.normal(size=(count, chains)) + 1j * rng.normal(size=(count, chains)))
    wave_i, wave_q = adc((noise + offsets[..., 0] + 1j * offsets[..., 1]) / FULL_SCALE)
    valid = regular_valid(count, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    return valid, data_i, data_q, after


def case_relearn_rewind(rng, chains, narrow):
    # A relearn at a gain step that moves the offsets, and a detection 30 sets
    # into its fast start, held for 100 sets. Both snapshots still hold the
    # offsets from before the step, and the rewind must leave the relearn's
    # estimate alone. A second detection after the fast start rewinds to it.
    change = RELEARN_START
    early = change + RELEARN_SETTLE + 30
    late = change + 400
    valid, data_i, data_q, after = offset_change(rng, LATE_COUNT, chains, change)
    hold_sets = np.zeros(LATE_COUNT, bool)
    hold_sets[change:change + RELEARN_SETTLE] = True
    hold_sets[early:early + 100] = True
    hold_sets[late:] = True
    measure = [f"relearn {change}", f"rewind {early - 1}", f"rewind {late - 1}"]
    measure += dc_start(after, change + 200, LATE_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_joint(rng, chains, narrow):
    # The offsets move without a relearn, and the full-shift loop follows
    # them. 100 sets later a detection and a relearn come in the same cycle,
    # and the relearn must win, so a fast start finds the new offsets at once
    # where the older snapshot holds the old ones.
    change = RELEARN_START
    joint = change + 100
    valid, data_i, data_q, after = offset_change(rng, LATE_COUNT, chains, change)
    measure = [f"rewind {joint - 1}", f"joint {joint}"]
    measure += dc_start(after, joint + LEARN_DONE, LATE_COUNT)
    return valid, data_i, data_q, np.zeros(LATE_COUNT, bool), [], [], measure


def case_loose(rng, chains, narrow):
    # A relearn at a gain step that moves the offsets, and 20 sets into its
    # fast start a loose hold, the search's tail of an unknown packet. The
    # relearn goes on under it and must find the new offsets.
    change = RELEARN_START
    tail = change + RELEARN_SETTLE + 20
    valid, data_i, data_q, after = offset_change(rng, LATE_COUNT, chains, change)
    hold_sets = np.zeros(LATE_COUNT, bool)
    hold_sets[change:change + RELEARN_SETTLE] = True
    hold_sets[tail:] = True
    measure = [f"relearn {change}", f"loose {tail} {LATE_COUNT}"]
    measure += dc_start(after, tail + LEARN_DONE, LATE_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_watch_body(rng, chains, narrow):
    # The settled estimates learn the body of a packet that nobody follows at
    # the full shift. A disable and enable 300 sets into the body restart the
    # unit, and the detector's tail of an unknown packet then holds every
    # chain until 80 sets after the body. The watch must keep the level seen
    # before the restart, so that the fall still clears the chains during the
    # hold. A detection 300 sets after the body rewinds and holds.
    offsets = OFFSETS[:chains]
    start, off, end = 300, 600, 1100
    detect = end + 300
    wave_i, wave_q = body_noise(rng, BODY_COUNT, chains, offsets, (start, end))
    first = regular_valid(off, 3, chains)
    second = regular_valid(BODY_COUNT - off, 3, chains, lead=200)
    valid = np.concatenate([first, second])
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    hold_sets = np.zeros(BODY_COUNT, bool)
    hold_sets[off:end + MASK_TAIL] = True
    hold_sets[detect:] = True
    measure = [f"disable {first.shape[0]} {first.shape[0] + 150}", f"rewind {detect - 1}"]
    measure += dc_start(offsets, end + MASK_TAIL + 32, detect)
    measure += dc_start(offsets, detect, BODY_COUNT)
    return valid, data_i, data_q, hold_sets, [], [], measure


def case_sat(rng, chains, narrow):
    built = cases.build("single", 12, [f"n_rx={chains}", "level=0", "snr=30", "gap=300",
                                       "clip=1"])
    wave = built.samples.T
    wave_i, wave_q = adc(wave)
    valid = regular_valid(wave.shape[0], 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    return valid, data_i, data_q, np.zeros(wave.shape[0], bool), [], [], []


def tone_wave(count, chains, freqs, amplitude, rng):
    n = np.arange(count)
    wave = np.zeros((count, chains), complex)
    start = 0
    for f, length in freqs:
        phase = 2 * np.pi * rng.random(chains)
        seg = n[start:start + length, None]
        wave[start:start + length] = amplitude * np.exp(1j * (2 * np.pi * f / FS * seg + phase))
        start += length
    return wave[:start]


def case_rot(rng, chains, narrow):
    fs_out = FS / (2 if narrow else 1)
    count = 2400 if not narrow else 4800
    wave = tone_wave(count, chains, [(1.3e6, count)], 1500 / FULL_SCALE, rng)
    wave_i, wave_q = adc(wave)
    valid = regular_valid(count, 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    sets_out = count // (2 if narrow else 1)
    step = sets_out // 6
    nco = [("freq", 0, freq_word(1.3e6, fs_out)),
           ("freq", step, freq_word(1.25e6, fs_out)),
           ("reset", 2 * step, 0),
           ("freq", 3 * step, -freq_word(0.7e6, fs_out)),
           ("freq", 4 * step, 5432109),
           ("reset", 5 * step, 0)]
    return valid, data_i, data_q, np.ones(count, bool), nco, [], ["phase_check"]


def case_decim(rng, chains, narrow):
    passband = [0.0, 0.3e6, -0.8e6, 1.5e6, -2.2e6, 3.0e6, -3.6e6, 4.0e6, -4.0625e6]
    stopband = [5.9375e6, -6.5e6, 7.2e6, -8.0e6, 8.8e6, -9.5e6, 9.9e6]
    length = 400
    segments = [(f, length) for f in passband + stopband]
    wave = tone_wave(length * len(segments), chains, segments, 1600 / FULL_SCALE, rng)
    wave_i, wave_q = adc(wave)
    valid = regular_valid(wave.shape[0], 3, chains)
    data_i, data_q = codes_on_strobes(valid, wave_i, wave_q)
    taps = halfband_taps() / 2.0 ** HB_FRAC
    measure = []
    for s, f in enumerate(passband + stopband):
        response = np.sum(taps * np.exp(-2j * np.pi * f / FS * np.arange(HB_TAPS)))
        gain_db = 20 * np.log10(abs(response))
        alias = ((f + 5e6) % 10e6) - 5e6
        kind = "pass" if f in passband else "stop"
        first = s * length // 2 + HB_TAPS
        last = (s + 1) * length // 2
        measure.append(f"tone {kind} {first} {last} {alias / 10e6:.9f} {1600} {gain_db:.6f}")
    w = np.linspace(0, 0.5, 20001)
    h = np.abs(np.exp(-2j * np.pi * np.outer(w, np.arange(HB_TAPS))) @ taps)
    band = h[w <= 4.0625e6 / FS]
    stop = h[w >= 5.9375e6 / FS]
    measure.append(f"filter {20 * np.log10(band.max() / band.min()):.6f} "
                   f"{-20 * np.log10(stop.max()):.3f}")
    return valid, data_i, data_q, np.ones(wave.shape[0], bool), [], [], measure


def case_strobe(rng, chains, narrow):
    count = 3000
    mask = ((1 << chains) - 1) & ~1
    reference = 1
    cycles = count * 5 + 100
    valid = np.zeros(cycles, dtype=np.int64)
    data_i = rng.integers(CODE_MIN, CODE_MAX + 1, (cycles, chains))
    data_q = rng.integers(CODE_MIN, CODE_MAX + 1, (cycles, chains))
    t = 20
    for _ in range(count):
        valid[t] |= 1 << reference
        for c in range(chains):
            if c == reference:
                continue
            roll = rng.random()
            if roll < 0.9:
                skew = int(rng.integers(-1, 2))
            elif roll < 0.95:
                skew = int(rng.choice([-2, 2]))
            else:
                continue
            valid[t + skew] |= 1 << c
        roll = rng.random()
        if roll < 0.06:
            valid[t + int(rng.integers(1, 3))] |= 1 << reference
            t += 3
        elif roll < 0.2:
            t += int(rng.integers(4, 8))
        else:
            t += 3
    valid = valid[:t + 60]
    data_i, data_q = data_i[:t + 60], data_q[:t + 60]
    return valid, data_i, data_q, np.zeros(count, bool), [("freq", 0, 123457)], [], \
        [f"mask {mask}"]


def case_slip(rng, chains, narrow):
    count = 3000
    data = rng.integers(-1500, 1501, (count, chains, 2))
    valid = regular_valid(count, 3, chains)
    data_i, data_q = codes_on_strobes(valid, data[..., 0], data[..., 1])
    sets_out = count // (2 if narrow else 1)
    slips = []
    k = 20
    while k < sets_out - 40:
        slips.append(("drop" if rng.random() < 0.5 else "insert", k))
        k += int(rng.integers(1, 60))
    return valid, data_i, data_q, np.zeros(count, bool), [("freq", 0, -777777)], slips, []


def case_rate(rng, chains, narrow):
    count = 2000
    data = rng.integers(CODE_MIN, CODE_MAX + 1, (count, chains, 2))
    valid = regular_valid(count, 3, chains)
    data_i, data_q = codes_on_strobes(valid, data[..., 0], data[..., 1])
    return valid, data_i, data_q, np.zeros(count, bool), [("freq", 0, 2222222)], [], \
        ["check_rate"]


def case_restart(rng, chains, narrow):
    """Two runs of random sets with a chain mask change between them."""
    count = 600
    data = rng.integers(CODE_MIN, CODE_MAX + 1, (2 * count, chains, 2))
    first = regular_valid(count, 3, chains)
    second = regular_valid(count, 3, chains, lead=20)
    valid = np.concatenate([first, second])
    data_i, data_q = codes_on_strobes(valid, data[..., 0], data[..., 1])
    change = first.shape[0]
    return valid, data_i, data_q, np.zeros(2 * count, bool), [("freq", 0, 3333333)], [], \
        [f"mask_change {change} {((1 << chains) - 1) & ~1}"]


def case_jump(rng, chains, narrow):
    # The rotation case with phase jumps, one with a frequency change on the same set
    valid, data_i, data_q, hold_sets, nco, slips, measure = case_rot(rng, chains, narrow)
    step = nco[1][1]
    nco += [("jump", step // 2, 3456789), ("jump", step, -1234567),
            ("jump", 3 * step + 7, (1 << FREQ_W) - 5)]
    return valid, data_i, data_q, hold_sets, nco, slips, measure


CASES = dict(dc=case_dc, rewind=case_rewind, relearn=case_relearn, startup=case_startup, mode=case_mode,
             body=case_body, body_mask=case_body_mask, enable_body=case_enable_body,
             body_hold=case_body_hold,
             relearn_body=case_relearn_body, relearn_rewind=case_relearn_rewind,
             joint=case_joint, loose=case_loose, watch_body=case_watch_body,
             sat=case_sat, rot=case_rot, decim=case_decim, strobe=case_strobe,
             slip=case_slip, rate=case_rate, restart=case_restart, jump=case_jump)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    args = dict(a.split("=", 1) for a in sys.argv[2:] if "=" in a)
    name = args.get("case", "rate")
    chains = int(args.get("chains", 4))
    narrow = int(args.get("narrow", 0)) != 0
    rng = np.random.default_rng(int(args.get("seed", 5)))

    valid, data_i, data_q, hold_sets, nco, slips, measure = CASES[name](rng, chains, narrow)
    mask = (1 << chains) - 1
    for line in measure:
        if line.startswith("mask "):
            mask = int(line.split()[1])
    if name == "sat":
        mask = ((1 << chains) - 1) & ~2

    # The mask or the mode may change once, or the unit may be disabled for a
    # while, which restarts it. The DC estimates of the chains enabled on both
    # sides of the change are kept.
    mask_wire = np.full(valid.shape[0], mask, dtype=np.int64)
    mode_wire = np.full(valid.shape[0], int(narrow), dtype=np.int64)
    off_wire = np.zeros(valid.shape[0], dtype=np.int64)
    bounds = [0, valid.shape[0]]
    segments = [(mask, narrow)]
    for line in measure:
        if line.startswith("disable "):
            at, until = (int(v) for v in line.split()[1:])
            off_wire[at:until] = 1
            bounds = [0, at, valid.shape[0]]
            segments = [(mask, narrow), (mask, narrow)]
        if line.startswith("mask_change "):
            at, new_mask = (int(v) for v in line.split()[1:])
            mask_wire[at:] = new_mask
            bounds = [0, at, valid.shape[0]]
            segments = [(mask, narrow), (new_mask, narrow)]
        if line.startswith("mode_change "):
            at, new_narrow = (int(v) for v in line.split()[1:])
            mode_wire[at:] = new_narrow
            bounds = [0, at, valid.shape[0]]
            segments = [(mask, narrow), (mask, new_narrow != 0)]

    set_list, cycle_list, raw_list, input_list, clip_list = [], [], [], [], []
    drops = 0
    sat = [0] * chains
    hold_wire = np.zeros(valid.shape[0], dtype=np.int64)
    dc_state = DcState(chains)
    for segment, (segment_mask, segment_narrow) in enumerate(segments):
        a, b = bounds[segment], bounds[segment + 1]
        sets, set_cycles, segment_drops = take_sets(valid[a:b], data_i[a:b], data_q[a:b],
                                                    segment_mask, chains)
        set_cycles = set_cycles + a
        drops += segment_drops
        for c in range(chains):
            if segment_mask >> c & 1:
                sat[c] += int(np.sum(np.any((sets[:, c] == CODE_MIN) | (sets[:, c] == CODE_MAX),
                                            axis=1)))

        # hold is sampled two cycles after the reference strobe of each set
        first_set = sum(len(x) for x in set_list)
        for n, t in enumerate(set_cycles):
            if first_set + n < hold_sets.shape[0] and hold_sets[first_set + n]:
                hold_wire[t:t + 3] |= 1
        holds = np.array([hold_wire[t + 2] & 1 for t in set_cycles], dtype=bool)

        # a rewind pulse comes one cycle after the DC stage of its set
        rewinds = np.zeros(sets.shape[0], dtype=bool)
        for line in measure:
            if line.startswith("rewind "):
                n = int(line.split()[1]) - first_set
                if 0 <= n < sets.shape[0]:
                    rewinds[n] = True
                    hold_wire[set_cycles[n] + 3] |= 2

        # a relearn pulse comes in the DC stage cycle of its set, which is held,
        # and a raise of the gain comes with it. A joint relearn comes with the
        # rewind after set n - 1 instead.
        relearns = np.zeros(sets.shape[0], dtype=bool)
        raises = np.zeros(sets.shape[0], dtype=bool)
        joints = np.zeros(sets.shape[0], dtype=bool)
        for line in measure:
            if line.startswith(("relearn ", "raise ", "joint ")):
                n = int(line.split()[1]) - first_set
                if 0 <= n < sets.shape[0]:
                    relearns[n] = True
                    if line.startswith("joint "):
                        joints[n - 1] = True
                        hold_wire[set_cycles[n - 1] + 3] |= 4
                    else:
                        hold_wire[set_cycles[n] + 2] |= 4
                    if line.startswith("raise "):
                        raises[n] = True
                        hold_wire[set_cycles[n] + 2] |= 16

        # a loose hold, over held sets first to last - 1
        looses = np.zeros(sets.shape[0], dtype=bool)
        for line in measure:
            if line.startswith("loose "):
                first, last = (int(v) - first_set for v in line.split()[1:])
                for n in range(max(first, 0), min(last, sets.shape[0])):
                    if holds[n]:
                        looses[n] = True
                        hold_wire[set_cycles[n]:set_cycles[n] + 3] |= 64

        # The clip flag comes from the captured codes, over both sets of a pair
        # in narrow mode
        clipped = np.any((sets == CODE_MIN) | (sets == CODE_MAX), axis=(1, 2))
        clean = remove_dc(sets, holds, looses, rewinds, relearns, raises, joints, segment_narrow,
                          segment_mask, dc_state)
        if segment_narrow:
            raw_list.append(decimate(clean))
            input_list.append(decimate(sets))
            cycle_list.append(set_cycles[1::2][:raw_list[-1].shape[0]])
            pairs = raw_list[-1].shape[0]
            clip_list.append(clipped[0:2 * pairs:2] | clipped[1:2 * pairs:2])
        else:
            raw_list.append(clean)
            input_list.append(sets)
            cycle_list.append(set_cycles)
            clip_list.append(clipped)
        set_list.append(sets)
        if segment + 1 < len(segments):
            nco.append(("restart", sum(x.shape[0] for x in raw_list), 0))

    for t in range(valid.shape[0]):
        hold_wire[t] |= 8 * mode_wire[t] | 32 * off_wire[t]

    sets = np.concatenate(set_list)
    raw = np.concatenate(raw_list)
    raw_input = np.concatenate(input_list)
    raw_cycles = np.concatenate(cycle_list)
    raw_clips = np.concatenate(clip_list)
    nco.sort(key=lambda item: item[1])
    phases = nco_phases(raw.shape[0], nco)
    rot, source = apply_slips(derotate(raw, phases), slips)

    with open(out / "stim.txt", "w") as f:
        f.write(f"{int(narrow)} {mask} {chains} {valid.shape[0]}\n")
        for t in range(valid.shape[0]):
            words = [str(valid[t]), str(hold_wire[t]), str(mask_wire[t])]
            for c in range(chains):
                words += [str(data_i[t, c]), str(data_q[t, c])]
            f.write(" ".join(words) + "\n")
    with open(out / "raw.txt", "w") as f:
        f.write(f"{raw.shape[0]}\n")
        for k in range(raw.shape[0]):
            words = [str(raw_cycles[k]), str(phases[k])] + [str(v) for v in raw[k].ravel()]
            words += [str(v) for v in raw_input[k].ravel()]
            words.append(str(int(raw_clips[k])))
            f.write(" ".join(words) + "\n")
    with open(out / "rot.txt", "w") as f:
        f.write(f"{rot.shape[0]}\n")
        for k in range(rot.shape[0]):
            f.write(" ".join([str(source[k])] + [str(v) for v in rot[k].ravel()]) + "\n")
    with open(out / "events.txt", "w") as f:
        for kind, at, value in nco:
            f.write(f"{kind} {at} {value}\n")
        for kind, at in slips:
            f.write(f"{kind} {at} 0\n")
        f.write("end 0 0\n")
    with open(out / "expect.txt", "w") as f:
        f.write("sat " + " ".join(str(v) for v in sat + [0] * (4 - chains)) + "\n")
        f.write(f"drop {drops}\n")
        f.write(f"latency {LATENCY_MAX}\n")
        for line in measure:
            if not line.startswith(("mask ", "mask_change ", "mode_change ", "rewind ",
                                    "relearn ", "raise ", "joint ", "loose ", "disable ")):
                f.write(line + "\n")
        f.write("end\n")
    print(f"{name}: {valid.shape[0]} cycles, {sets.shape[0]} sets, {raw.shape[0]} raw, "
          f"{rot.shape[0]} rot, {drops} dropped, saturated {sat}, {int(raw_clips.sum())} raw "
          "sets flagged")


if __name__ == "__main__":
    main()
