import os
import subprocess
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

from dvr_model import cases, channel, phy, rx

SEED = 3
MODEL = Path(__file__).resolve().parents[1]
NAMES = sorted(cases.CASES)

# Causes the receiver must give per case, in detection order (None: see the test)
CAUSES = {
    "single": [0],
    "burst": [0, 0, 0, 0],
    "noise": None,
    "tone": [1, 0],
    "hdr_crc_fail": [2, 0],
    "unsupported": [3, 0],
    "preempt": [4, 0],
    "signal_loss": [5, 0],
    "stray_trigger": [1, 0],
    "order": [0, 1, 0, 1, 0],
    # The receiver does not see the timed writes, so the disabled packet decodes here
    "disable": [0, 0],
}

# Optional lines after "cfo .. sco ..", each with its number of values
OPTIONAL = {"header": 1, "symbols": 1, "slips": 1, "gain": 1, "air": 2, "truncated": 2,
            "reach": 1, "flush": 1}


@pytest.fixture(scope="module")
def written(tmp_path_factory):
    """Run the command line for every case at once; returns {name: folder}."""
    root = tmp_path_factory.mktemp("cases")
    env = dict(os.environ, PYTHONPATH=str(MODEL), OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1")
    runs = {}
    for name in NAMES:
        command = [sys.executable, "-m", "dvr_model", "--case", name, "--seed", str(SEED),
                   "--out", str(root / name)]
        runs[name] = subprocess.Popen(command, env=env, stdout=subprocess.PIPE,
                                      stderr=subprocess.STDOUT, text=True)
    for name, run in runs.items():
        output, _ = run.communicate(timeout=120)
        assert run.returncode == 0, f"{name}: {output}"
    return {name: root / name for name in NAMES}


def read_wave(path):
    with open(path) as f:
        header = f.readline().split()
        assert len(header) == 4 and header[0] == "chains" and header[2] == "samples"
        chains, samples = int(header[1]), int(header[3])
        rows = [line.split() for line in f]
    assert len(rows) == samples
    assert all(len(row) == 2 * chains for row in rows)
    table = np.array(rows, float)
    return table[:, 0::2].T + 1j * table[:, 1::2].T


def read_block(lines, title, index):
    """One record block from its title line to end, checked line by line against the format."""
    block = {}
    words = lines.pop(0).split()
    assert words[:3] == [title, str(index), "start"] and len(words) == 4, words
    block["start"] = int(words[3])
    for key, count in (("fields", 7), ("result", 4), ("rssi", 4), ("sinr", 4)):
        words = lines.pop(0).split()
        assert words[0] == key and len(words) == count + 1, words
        block[key] = [int(v) for v in words[1:]]
    words = lines.pop(0).split()
    assert words[0] == "cfo" and words[2] == "sco" and len(words) == 4
    block["cfo"], block["sco"] = int(words[1]), int(words[3])
    words = lines.pop(0).split()
    while words[0] in OPTIONAL:
        assert len(words) == OPTIONAL[words[0]] + 1 and words[0] not in block, words
        if words[0] == "flush":
            block["flush"] = words[1]
        else:
            base = 16 if words[0] == "header" else 10
            values = [int(v, base) for v in words[1:]]
            block[words[0]] = values[0] if len(values) == 1 else values
        words = lines.pop(0).split()
    assert words[0] == "payload" and len(words) == 2
    count = int(words[1])
    payload = b""
    while len(payload) < count:
        text = lines.pop(0)
        assert len(text) <= 64 and len(text) % 2 == 0
        payload += bytes.fromhex(text)
    assert len(payload) == count
    block["payload"] = payload
    assert lines.pop(0) == "end"
    return block


def read_expect(path):
    """Packet blocks of expect.txt, each with the alternate blocks that follow it."""
    lines = Path(path).read_text().splitlines()
    head = lines.pop(0).split()
    assert head[0] == "packets" and len(head) == 2
    packets = []
    for index in range(int(head[1])):
        block = read_block(lines, "packet", index)
        block["alternates"] = []
        while lines and lines[0].startswith("alternate "):
            block["alternates"].append(read_block(lines, "alternate", index))
        packets.append(block)
    assert lines == []
    return packets


def check_record(block, chains):
    cause, hdr_ok, pay_ok, delivered = block["result"]
    length, mcs, nss = block["fields"][:3]
    assert 0 <= cause <= 8
    assert delivered == len(block["payload"])

    # flags and byte count by cause, as the record table gives them
    if cause == 0:
        assert hdr_ok == 1 and delivered == length
    elif cause in (1, 2):
        assert (hdr_ok, pay_ok, delivered) == (0, 0, 0)
    elif cause == 3:
        assert (hdr_ok, pay_ok, delivered) == (1, 0, 0)
    else:
        assert pay_ok == 0 and delivered % 4 == 0 and delivered < max(length, 1)

    assert all(-127 <= r <= 127 for r in block["rssi"][:chains])
    assert all(r == rx.RSSI_ABSENT for r in block["rssi"][chains:])
    assert all(0 <= s <= 255 for s in block["sinr"])
    if cause in (1, 2, 3):
        assert block["sinr"] == [0, 0, 0, 0]
    else:
        assert all(s == 0 for s in block["sinr"][nss:])


@pytest.mark.parametrize("name", NAMES)
def test_files_follow_the_format(written, name):
    folder = written[name]
    wave = read_wave(folder / "wave.txt")
    packets = read_expect(folder / "expect.txt")
    for block in packets:
        check_record(block, wave.shape[0])

    # detection order
    starts = [block["start"] for block in packets]
    assert starts == sorted(starts)
    assert all(0 <= s < wave.shape[1] for s in starts)

    config = folder / "config.txt"
    if config.exists():
        for line in config.read_text().splitlines():
            words = line.split()
            assert words[0] == "write" and len(words) == 3
            int(words[1], 16), int(words[2], 16)


@pytest.mark.parametrize("name", NAMES)
def test_records_match_what_was_sent(written, name):
    case = cases.build(name, SEED)
    packets = read_expect(written[name] / "expect.txt")
    wave = read_wave(written[name] / "wave.txt")
    assert wave.shape == case.samples.shape
    assert np.allclose(wave, case.samples, rtol=1e-6, atol=1e-12)

    causes = [block["result"][0] for block in packets]
    if name == "noise":
        # a false trigger must still close with a record and send nothing
        assert all(c != 0 for c in causes)
        assert all(block["result"][3] == 0 for block in packets)
        return
    assert causes == CAUSES[name]

    sent = {s.start: s for s in case.sent if s.info is not None}
    for block in packets:
        cause = block["result"][0]
        match = sent.get(block["start"])
        if match is None:
            # not a packet: a tone or a stray burst times out with empty fields
            assert cause == 1 and block["fields"][:6] == [0] * 6
            continue
        info = match.info
        f = info.fields
        assert block["fields"] == [f["length"], f["mcs"], f["nss"], f["sgi"], f["bf"], f["seed"],
                                   int(match.narrow)]
        assert block["air"] == [match.start, match.start + info.n_samples - 1]
        if cause == 0:
            assert block["result"][1:3] == [1, 1]
            assert block["payload"] == info.payload
            assert block["header"] == phy.header_word(f)
            assert block["symbols"] == info.n_sym
        elif cause in (2, 3):
            assert block["payload"] == b""
        else:
            assert 0 < len(block["payload"]) <= match.delivered
            assert block["payload"] == info.payload[:len(block["payload"])]


@pytest.mark.parametrize("name", NAMES)
def test_record_lines_of_every_cause(written, name):
    for block in read_expect(written[name] / "expect.txt"):
        cause = block["result"][0]
        for key in ("header", "symbols", "slips", "gain"):
            assert key in block, key

        # the locked gain puts the strongest enabled chain at the AGC target
        levels = [r for r in block["rssi"] if r != rx.RSSI_ABSENT]
        assert block["gain"] == min(max(64 - cases.AGC_TARGET - max(levels), 0), 127)
        if cause == 1:
            assert block["header"] == 0 and block["symbols"] == 0 and block["slips"] == 0
        if cause in (2, 3):
            assert block["header"] != 0 and block["symbols"] == 0
        if cause == 3:
            length, mcs, nss = block["fields"][:3]
            assert block["header"] & 0xFFF == length


def test_config_enables_the_receiver(written):
    for name in NAMES:
        lines = (written[name] / "config.txt").read_text().split()
        assert lines[:2] == ["write", "004"] and int(lines[2], 16) & cases.CTRL_ENABLE


def test_tx_only_prediction(tmp_path):
    env = dict(os.environ, PYTHONPATH=str(MODEL))
    command = [sys.executable, "-m", "dvr_model", "--case", "preempt", "--seed", str(SEED),
               "--out", str(tmp_path), "--tx-only"]
    subprocess.run(command, env=env, check=True, capture_output=True)
    lines = (tmp_path / "expect.txt").read_text().splitlines()
    results = [line.split() for line in lines if line.startswith("result")]
    assert [r[1] for r in results] == ["4", "0"]
    assert all(r[5] == "transmitter" for r in results)


def test_clock_offset_runs_across_the_capture():
    ppm = 40.0
    settings = [f"sco={ppm}", "count=3", "length=800", "mcs=0"]
    case = cases.build("burst", SEED, settings)
    drifting = [s.start for s in case.sent]
    steady = [s.start for s in cases.build("burst", SEED, settings[1:]).sent]

    # later packets arrive earlier by the drift accumulated since sample 0
    for moved, nominal in zip(drifting, steady):
        assert moved == round(channel.sco_position(nominal, ppm))
    assert steady[-1] - drifting[-1] >= 1
    assert case.samples.shape[1] == channel.sco_length(steady[-1] + (steady[1] - steady[0]), ppm)

    records = rx.receive(case.samples, rx.RxConfig())
    assert [r.cause for r in records] == [0, 0, 0]
    for record, sent in zip(records, case.sent):
        assert record.payload == sent.info.payload
        assert abs(record.start - sent.start) <= 4


def test_paired_offset_draws_share_payload_and_noise():
    base = ["mcs=0", "length=200", "snr=6", "paired=1", "n_rx=2", "streams=1"]
    still = cases.build("single", 7001, base + ["cfo=0", "sco=0"])
    moved = cases.build("single", 7001, base + ["cfo=-200000", "sco=40"])
    assert still.sent[0].info.payload == moved.sent[0].info.payload
    # the capture holds noise alone ahead of the packet
    np.testing.assert_array_equal(still.samples[:, :300], moved.samples[:, :300])


def test_margin_redraws_a_draw_that_decodes_only_just(tmp_path):
    entry = dict(name="single", seed=7010, settings=["mcs=0", "length=20"])
    plain = cases.write_sequence(tmp_path / "plain", [entry], 1, 1)

    # a margin the model cannot meet on any draw
    with pytest.raises(ValueError):
        cases.write_sequence(tmp_path / "hopeless", [dict(entry, margin=["snr=-10"], redraw=1)], 1, 1)

    # a margin it meets keeps the draw, with the records of the entry's own settings
    kept = cases.write_sequence(tmp_path / "kept", [dict(entry, margin=["snr=20"])], 1, 1)
    assert kept == plain
    expect = (tmp_path / "kept" / "case00" / "expect.txt").read_text()
    assert expect == (tmp_path / "plain" / "case00" / "expect.txt").read_text()


def test_alternate_blocks_follow_their_packet(tmp_path):
    case = cases.build("single", SEED, ["mcs=2", "length=40"])
    expected = [replace(e, source="receiver") for e in cases.expected_from_transmitter(case) * 2]
    own = expected[1]
    expected[1] = replace(own, truncated=(8, 8), flush="payload",
                          alternates=[replace(own, sco=own.sco + 50), replace(own, sco=own.sco - 50)])
    cases.write_expect(tmp_path / "expect.txt", expected)
    packets = read_expect(tmp_path / "expect.txt")
    assert [len(block["alternates"]) for block in packets] == [0, 2]
    first, second = packets[1]["alternates"]
    assert (first["sco"], second["sco"]) == (own.sco + 50, own.sco - 50)

    # The candidates keep what the case set on the packet
    assert first["truncated"] == second["truncated"] == [8, 8]
    assert first["flush"] == second["flush"] == packets[1]["flush"] == "payload"
