# =============================================================================
# test_block.py : whole-engine event model
# =============================================================================

import random
from dataclasses import replace

from conftest import rtp_frame

from sps_model import Block, Flow, FlowLeg, FlowParams, GlobalConfig, Group, Rx
from sps_model.fixed import tick_for_hz, to_rate
from sps_model.shaper import conformance

FLOW = 5


def flow_params():
    return FlowParams(ring_base=256, ring_log=6, tick=tick_for_hz(90_000), delay=200_000,
                      rate_x=to_rate(0.5), rate_t=to_rate(1.0), tau=2_000, nominal_len=124,
                      dst_mac=0x01005E000001, src_mac=0x020000000001, src_ip=0x0A000001,
                      dst_ip=0xEF000001, src_port=1000, dst_port=2000, ssrc=0x11, dscp=34)


def build():
    block = Block(GlobalConfig(rx_enable=1))
    block.set_params(FLOW, flow_params())
    for leg in range(2):
        block.add_key(leg, 0xEF010101, 5004, FLOW)
    block.enable(FLOW, 0)
    return block


def test_hitless_merge_of_two_lossy_legs():
    generator = random.Random(9)
    block = build()
    count = 300
    for index in range(count):
        seq = (65500 + index) & 0xFFFF
        frame = rtp_frame(dst_ip="239.1.1.1", dst_port=5004, seq=seq, timestamp=index * 9)
        time = 1000 + index * 100_000
        lost = generator.randrange(2) if generator.random() < 0.2 else None
        for leg in range(2):
            if leg != lost:
                block.frame(leg, frame, time + leg * generator.randrange(0, 150_000))
    block.run(40_000_000)
    sent = [item for item in block.sent if item.flow == FLOW]
    assert [item.ext for item in sent] == [(index - 36) & 0xFFFFFFFF for index in range(count)]
    assert all(item.adt >= item.deadline for item in sent)
    params = block.params[FLOW]
    peak, sustained = conformance([(item.adt, len(item.frame)) for item in sent],
                                  params.rate_x, params.rate_t, params.tau)
    assert not peak and not sustained
    received = sum(block.counters.get(1, FlowLeg.RECEIVED, leg, FLOW) for leg in range(2))
    duplicates = sum(block.counters.get(1, FlowLeg.DUPLICATE, leg, FLOW) for leg in range(2))
    assert received - duplicates == count


def test_miss_and_bad_frames_are_counted():
    block = build()
    block.frame(0, rtp_frame(dst_ip="239.9.9.9"), 100)
    block.frame(1, rtp_frame(), 100, mac_error=True)
    block.run(10_000)
    assert block.counters.get(0, Rx.LOOKUP_MISS, 0) == 1
    assert block.counters.get(0, Rx.MAC_ERROR, 1) == 1
    assert block.counters.get(0, Rx.FRAME, 0) == 1


def test_disable_flushes_and_drops_later_packets():
    block = build()
    for index in range(5):
        block.frame(0, rtp_frame(seq=index, timestamp=index * 90), 1000 + index * 100)
    block.disable(FLOW, 5000)
    block.frame(0, rtp_frame(seq=9, timestamp=900), 6000)
    block.run(1_000_000)
    assert block.sent == []
    assert block.counters.get(2, 4, 0, FLOW) == 5
    assert block.counters.get(0, Rx.DISABLED, 0) == 1
    assert block.merge.claimed_count[FLOW] == 0


def test_discard_below_play_pointer_leaves_window_base():
    # Seq 1 arrives just before seq 2 is released past it, so its write
    # completes below P while seq 2 is still in the shaper.
    block = build()
    block.frame(0, rtp_frame(seq=0, timestamp=0), 1000)
    block.frame(0, rtp_frame(seq=2, timestamp=2), 2000)
    block.frame(1, rtp_frame(seq=1, timestamp=1), 223_123)
    block.run(223_733)
    assert block.counters.get(2, 3, 0, FLOW) == 1
    assert block.merge.flows[FLOW].base == 1
    block.run(1_000_000)
    assert [item.ext for item in block.sent] == [0, 2]
    assert block.merge.flows[FLOW].base == 3
    assert block.merge.claimed_count[FLOW] == 0


def test_playout_releases_into_both_regulator_places():
    # Six packets due together: two leave the playout at once, and each later
    # one follows the credit of the packet two ahead of it.
    block = build()
    for index in range(6):
        block.frame(0, rtp_frame(seq=index, timestamp=0), 1000 + index * 200)
    block.run(1_000_000)
    sent = [item for item in block.sent if item.flow == FLOW]
    assert [item.ext for item in sent] == list(range(6))
    assert sent[0].release == sent[1].release == sent[0].entry
    assert [item.release for item in sent[2:]] == [item.entry for item in sent[:-2]]
    assert all(later.entry >= earlier.adt for earlier, later in zip(sent, sent[1:]))


def test_empty_flow_restarts_at_resync():
    # Review finding U2 at N = 4, K = 2: 10 to 12 lost on both legs and the
    # write of 13 fails, so nothing of the window reaches the playout.
    block = build()
    block.set_params(FLOW, replace(flow_params(), ring_log=2))
    block.write_error = lambda accepted: accepted.seq == 13
    for seq in list(range(5, 10)) + [13] + list(range(14, 26)):
        frame = rtp_frame(seq=seq, timestamp=seq * 90)
        time = seq * 1_000_000
        block.frame(0, frame, time)
        if seq != 13:
            block.frame(1, frame, time + 50_000)
    block.run(40_000_000)

    sent = [(item.ext, int.from_bytes(item.frame[44:46], "big")) for item in block.sent]
    assert sent == [(seq, seq) for seq in range(5, 10)] + [(seq - 3, seq) for seq in range(18, 26)]
    for leg in range(2):
        assert block.counters.get(Group.FLOW_LEG, FlowLeg.TOO_FAR, leg, FLOW) == 4
    assert block.counters.get(Group.FLOW, Flow.RESYNC, 0, FLOW) == 1
    assert block.counters.get(Group.FLOW, Flow.DISCARDED, 0, FLOW) == 1
    assert block.counters.get(Group.FLOW, Flow.SKIPPED, 0, FLOW) == 0
    assert block.merge.flows[FLOW].base == 23 and block.merge.claimed_count[FLOW] == 0
