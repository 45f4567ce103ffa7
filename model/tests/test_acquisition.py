import pytest

from dvr_model import cases, phy, rx, sync


def records(name, seed, settings, chains=4):
    case = cases.build(name, seed, settings + [f"n_rx={chains}"])
    cfg = rx.RxConfig(n_chains=chains, n_streams=min(chains, 4), chain_mask=(1 << chains) - 1)
    return case, rx.receive(case.samples, cfg)


@pytest.mark.parametrize("seed", range(1, 11))
def test_no_detection_on_packet_tail(seed):
    # Seed 2 used to give a second record from the correlation transient at the
    # packet's end, before the detector's sums restarted on the gain return
    case, results = records("single", seed, ["mcs=7", "length=1000", "nss=1"])
    assert [r.cause for r in results] == [rx.CAUSE_NONE]
    assert results[0].pay_crc_ok


def test_restart_clears_tail_transient():
    case = cases.build("single", 2, ["mcs=7", "length=1000", "nss=1", "n_rx=4"])
    cfg = sync.SyncConfig()
    metric, _ = sync.delay_correlation(case.samples, cfg.corr_length)
    end = case.sent[0].start + case.sent[0].info.n_samples
    tail = slice(end, end + 60)
    assert metric[tail].max() > 1.0
    restarted = sync.restart_metric(case.samples, metric, end, cfg)
    assert restarted[tail].max() < cfg.threshold
    assert (restarted[:end] == metric[:end]).all()


@pytest.mark.parametrize("snr", [10, 30])
@pytest.mark.parametrize("settings", [["nss=2"], ["nss=4"], ["nss=1", "bf=1"]])
def test_several_transmit_antennas_acquire(settings, snr):
    for seed in range(1, 4):
        case, results = records("single", seed, settings + [f"snr={snr}", "mcs=2", "length=100"])
        t1 = case.sent[0].start + phy.STF_LEN + phy.LTF_GI
        assert [r.cause for r in results] == [rx.CAUSE_NONE]
        assert results[0].hdr_crc_ok
        assert -6 <= results[0].start + phy.STF_LEN + phy.LTF_GI - t1 <= 0
