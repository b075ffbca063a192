# =============================================================================
# test_ptp_match_pipeline.py : matcher timing and the clear of its pipeline
# =============================================================================

import pytest

from sps_ptp_model import match as m

NS = 1 << 16
PARENT = m.port_identity(0x0011_22FF_FE33_4455, 1)
OTHER_PARENT = m.port_identity(0x0066_77FF_FE88_99AA, 3)
OWN = m.port_identity(0x00AA_BBFF_FECC_DDEE, 2)
CLEAR = 100


def config(parent=PARENT):
    return m.MatchConfig(domain=0, parent_port=parent, own_port=OWN)


def sync(ns, seq_id=1, parent=PARENT):
    return m.PtpMessage(m.MSG_SYNC, 0, False, 0, parent, seq_id, 10, 0, stamp=m.Stamp(10, ns, 0))


def delay_req(seq_id):
    return m.PtpMessage(m.MSG_DELAY_REQ, 0, source_port=OWN, seq_id=seq_id, stamp=m.Stamp(10, 5_000, 0))


def delay_resp(seq_id, parent=PARENT):
    return m.PtpMessage(m.MSG_DELAY_RESP, 0, False, 0, parent, seq_id, 10, 5_800, OWN)


def run(messages, clear_at=CLEAR, last=CLEAR + 30, new_config=None):
    """messages maps a cycle to (rx, tx); returns the samples and pulses by cycle."""
    pipeline = m.MatchPipeline(config())
    samples, pulses = {}, {}
    for cycle in range(last):
        rx, tx = messages.get(cycle, (None, None))
        sample = pipeline.cycle(cycle, 0, rx=rx, tx=tx, clear=cycle == clear_at, config=new_config)
        if sample is not None:
            samples[cycle] = sample
        if pipeline.pulses:
            pulses[cycle] = pipeline.pulses
    return pipeline, samples, pulses


def test_latencies_without_clear():
    messages = {10: (sync(700), None), 20: (None, delay_req(3)), 30: (delay_resp(3), None),
                40: (delay_resp(4), None)}
    pipeline, samples, pulses = run(messages, clear_at=None)
    assert sorted(samples) == [19, 39]
    assert samples[19].value == 700 * NS
    assert samples[39].value == (700 * NS + 800 * NS) >> 1
    assert pulses[19] == ("sync_sample",) and pulses[39] == ("delay_sample",)
    assert pulses[42] == ("delay_resp_unmatched",)


@pytest.mark.parametrize("arrival", range(CLEAR - 12, CLEAR + 2))
def test_clear_discards_sync_samples_in_flight(arrival):
    pipeline, samples, pulses = run({arrival: (sync(700), None)})
    if arrival <= CLEAR - 10 or arrival >= CLEAR:
        assert list(samples) == [arrival + m.SAMPLE_LATENCY]
        assert pipeline.counters["sync_sample"] == 1
    else:
        assert samples == {} and pipeline.counters["sync_sample"] == 0
        assert len(pipeline.discarded) == 1


@pytest.mark.parametrize("arrival", range(CLEAR - 10, CLEAR))
def test_clear_discards_delay_samples_in_flight(arrival):
    messages = {CLEAR - 40: (sync(700), None), CLEAR - 30: (None, delay_req(3)),
                arrival: (delay_resp(3), None)}
    pipeline, samples, pulses = run(messages)
    delay_left = arrival <= CLEAR - 10
    assert list(samples) == [CLEAR - 31] + ([arrival + m.SAMPLE_LATENCY] if delay_left else [])
    assert pipeline.counters["delay_sample"] == int(delay_left)


@pytest.mark.parametrize("arrival", range(CLEAR - 9, CLEAR))
def test_clear_cuts_delay_resp_no_sync(arrival):
    messages = {CLEAR - 30: (None, delay_req(3)), arrival: (delay_resp(3), None)}
    pipeline, samples, pulses = run(messages)
    counted = arrival <= CLEAR - 7
    assert pipeline.counters["delay_resp_no_sync"] == int(counted)


def test_clear_keeps_the_other_counts():
    messages = {CLEAR - 5: (delay_resp(7), None),
                CLEAR - 4: (m.PtpMessage(m.MSG_FOLLOW_UP, 0, source_port=PARENT, seq_id=2), None),
                CLEAR - 3: (m.PtpMessage(m.MSG_SYNC, 0, True, 0, PARENT, 5, stamp=m.Stamp(10, 0, 0)), None),
                CLEAR - 2: (m.PtpMessage(m.MSG_SYNC, 0, True, 0, PARENT, 6, stamp=m.Stamp(10, 0, 0)), None),
                CLEAR - 1: (m.PtpMessage(m.MSG_SYNC, 0, False, 0, PARENT, 8, 10, 1 << 30,
                                         stamp=m.Stamp(10, 0, 0)), None)}
    pipeline, samples, pulses = run(messages)
    counters = pipeline.counters
    assert counters["delay_resp_unmatched"] == 1 and counters["follow_up_unmatched"] == 1
    assert counters["sync_replaced"] == 2 and counters["bad_origin"] == 1
    assert samples == {}


def test_no_old_parent_sample_after_a_parent_change():
    # Parent A until the clear, B from the message of the clear cycle on
    messages = {cycle: (sync(300, seq_id=cycle), None) for cycle in range(CLEAR - 20, CLEAR)}
    messages.update({cycle: (sync(2_500, seq_id=cycle, parent=OTHER_PARENT), None)
                     for cycle in range(CLEAR, CLEAR + 5)})
    pipeline, samples, pulses = run(messages, new_config=config(OTHER_PARENT))
    assert [cycle for cycle in samples if CLEAR <= cycle < CLEAR + 9] == []
    assert {sample.value for cycle, sample in samples.items() if cycle >= CLEAR} == {2_500 * NS}
    assert pipeline.counters["sync_sample"] == 11 + 5


def test_clear_empties_the_waiting_messages():
    messages = {CLEAR - 50: (sync(700), None), CLEAR - 40: (None, delay_req(3)),
                CLEAR + 5: (delay_resp(3), None)}
    pipeline, samples, pulses = run(messages)
    assert pipeline.counters["delay_resp_unmatched"] == 1
    assert pipeline.matcher.last_sync is None
