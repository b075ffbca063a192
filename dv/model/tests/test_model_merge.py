# =============================================================================
# test_model_merge.py : sequence extension, window, resync and stale tests
# =============================================================================

from sps_model import merge as m
from sps_model.params import FlowParams, GlobalConfig

FLOW = 3


def setup(ring_log=4, **config):
    params = [FlowParams() for _ in range(8)]
    params[FLOW] = FlowParams(ring_base=64, ring_log=ring_log)
    merge = m.Merge(GlobalConfig(**config), params, flows=8, slots=256)
    merge.enable(FLOW)
    return merge


def feed(merge, events, now=0):
    return [merge.packet(FLOW, leg, seq, ssrc, now + index) for index, (leg, seq, ssrc) in enumerate(events)]


def release_all(merge):
    for slot, claim in enumerate(merge.claimed):
        if claim is not None:
            merge.free(claim[0], claim[1], slot, True)


def test_start_and_duplicate_on_other_leg():
    merge = setup()
    first, copy = feed(merge, [(0, 100, 1), (1, 100, 1)])
    assert first.kind == m.ACCEPT and first.start and first.ext == 100
    assert first.slot == 64 + (100 % 16)
    assert copy.kind == m.DUPLICATE


def test_wrap_with_legs_on_opposite_sides():
    merge = setup()
    decisions = feed(merge, [(0, 65534, 1), (0, 65535, 1), (0, 0, 1), (1, 65535, 1), (0, 1, 1),
                             (1, 0, 1), (1, 1, 1)])
    kinds = [decision.kind for decision in decisions]
    assert kinds == [m.ACCEPT, m.ACCEPT, m.ACCEPT, m.DUPLICATE, m.ACCEPT, m.DUPLICATE, m.DUPLICATE]
    assert [decision.ext for decision in decisions[:3]] == [0xFFFFFFFE, 0xFFFFFFFF, 0]


def test_late_and_too_far():
    merge = setup()
    feed(merge, [(0, 1000, 1)])
    release_all(merge)
    late, far = feed(merge, [(0, 999, 1), (0, 1001 + 16, 1)])
    assert late.kind == m.LATE
    assert far.kind == m.TOO_FAR


def test_overrun_when_ring_slot_still_held():
    merge = setup()
    feed(merge, [(0, 10, 1)])
    merge.free(FLOW, 10, merge.slot_of(FLOW, 10), False)
    decisions = feed(merge, [(0, 11, 1)])
    assert decisions[0].kind == m.ACCEPT
    merge.flows[FLOW].base = 12
    merge.claimed[merge.slot_of(FLOW, 11)] = (FLOW, 11, 0)
    overrun = feed(merge, [(0, 27, 1)])[0]
    assert overrun.kind == m.OVERRUN


def test_new_ssrc_resyncs_after_k_and_first_maps_to_high_plus_one():
    merge = setup()
    feed(merge, [(0, 500, 1), (0, 501, 1)])
    restart = feed(merge, [(0, 7, 2), (0, 8, 2)], now=100)
    assert restart[0].kind == m.CANDIDATE
    assert restart[1].kind == m.ACCEPT and restart[1].resync and restart[1].ext == 503
    lagging = feed(merge, [(1, 7, 2), (1, 8, 2)], now=200)
    assert lagging[0].kind == m.ACCEPT and lagging[0].ext == 502
    assert lagging[1].kind == m.DUPLICATE


def test_old_ssrc_is_stale_and_expires():
    merge = setup(stale_window=1000)
    feed(merge, [(0, 500, 1)])
    feed(merge, [(0, 7, 2), (0, 8, 2)], now=10)
    assert feed(merge, [(1, 501, 1)], now=20)[0].kind == m.STALE
    expired = feed(merge, [(1, 501, 1), (1, 502, 1)], now=5000)
    assert expired[0].kind == m.CANDIDATE


def test_same_ssrc_restart_continues():
    merge = setup(ring_log=4)
    feed(merge, [(0, 5000, 1), (0, 5001, 1)])
    release_all(merge)
    restart = feed(merge, [(0, 10, 1), (0, 11, 1), (0, 12, 1)], now=100)
    assert [decision.kind for decision in restart] == [m.LATE, m.ACCEPT, m.ACCEPT]
    assert restart[1].resync and restart[1].ext == 5003
    assert restart[2].ext == 5004
    # Old-offset copies still arriving on the other leg are stale.
    assert feed(merge, [(1, 5001, 1)], now=200)[0].kind == m.STALE


def test_lagging_leg_does_not_take_over():
    merge = setup(ring_log=4, leg_holdoff=1000)
    feed(merge, [(0, 100, 1)])
    for seq in range(101, 140):
        feed(merge, [(0, seq, 1)], now=seq)
        release_all(merge)
    # Leg 1 replays far behind while leg 0 keeps delivering.
    lag = feed(merge, [(1, 101, 1), (1, 102, 1), (1, 103, 1)], now=150)
    assert all(decision.kind == m.LATE for decision in lag)
    assert not merge.flows[FLOW].prev_valid


def test_resync_k_of_zero_acts_as_one():
    merge = setup(resync_k=0)
    feed(merge, [(0, 100, 1)])
    decision = feed(merge, [(0, 9, 7)], now=10)[0]
    assert decision.resync and decision.ext == 101


def test_loss_and_order_per_leg():
    merge = setup()
    decisions = feed(merge, [(0, 10, 1), (0, 13, 1), (0, 12, 1)])
    assert decisions[1].lost == 2
    assert decisions[2].out_of_order


def test_lagging_leg_takes_over_after_holdoff():
    merge = setup(ring_log=4, leg_holdoff=1000)
    feed(merge, [(0, 100, 1)])
    for seq in range(101, 140):
        feed(merge, [(0, seq, 1)], now=seq)
        release_all(merge)
    takeover = feed(merge, [(1, 101, 1), (1, 102, 1)], now=5000)
    assert takeover[0].kind == m.LATE
    assert takeover[1].resync and takeover[1].ext == 141


def test_resync_beyond_window_is_too_far_and_stands():
    merge = setup(ring_log=2)
    feed(merge, [(0, 10, 1), (0, 11, 1), (0, 12, 1), (0, 13, 1)])
    decisions = feed(merge, [(0, 900, 5), (0, 901, 5)], now=100)
    assert decisions[1].resync and decisions[1].kind == m.TOO_FAR
    assert merge.flows[FLOW].ssrc == 5


def test_run_repeat_is_ignored_and_count_saturates():
    merge = setup(resync_k=3)
    feed(merge, [(0, 10, 1)])
    decisions = feed(merge, [(0, 50, 2), (0, 50, 2), (0, 51, 2), (0, 52, 2)], now=10)
    assert [decision.resync for decision in decisions] == [False, False, False, True]
    assert decisions[3].ext == 13


def test_start_extends_by_sign():
    merge = setup()
    start = feed(merge, [(0, 0x8005, 1)])[0]
    assert start.ext == 0xFFFF8005 and merge.flows[FLOW].base == 0xFFFF8005


def test_new_ssrc_candidate_counts_nothing_else():
    merge = setup(resync_k=3)
    feed(merge, [(0, 500, 1)])
    candidates = feed(merge, [(1, 7, 2), (1, 8, 2)], now=10)
    assert [decision.kind for decision in candidates] == [m.CANDIDATE, m.CANDIDATE]
    assert not any(decision.lost or decision.out_of_order for decision in candidates)


def test_previous_offset_unused_after_new_ssrc():
    # After a resync to a new SSRC the new stream is never stale.
    merge = setup(ring_log=4)
    feed(merge, [(0, 500, 1)])
    feed(merge, [(0, 495, 2), (0, 496, 2)], now=10)
    assert merge.flows[FLOW].prev_ssrc == 1
    assert feed(merge, [(1, 495, 2)], now=20)[0].kind == m.ACCEPT


def test_same_ssrc_resync_clears_leg_history():
    merge = setup(ring_log=4, leg_holdoff=50)
    feed(merge, [(0, 5000, 1), (1, 5000, 1)])
    release_all(merge)
    feed(merge, [(0, 10, 1), (0, 11, 1)], now=100)
    assert merge.flows[FLOW].leg_high == [5002, None]
    copies = feed(merge, [(1, 10, 1), (1, 11, 1)], now=200)
    assert [decision.ext for decision in copies] == [5001, 5002]
    assert not any(decision.out_of_order for decision in copies)


# =============================================================================
# Window base and FREE
# =============================================================================

def test_free_without_advance_keeps_base():
    merge = setup()
    feed(merge, [(0, 10, 1), (0, 11, 1), (0, 12, 1)])
    assert merge.free(FLOW, 11, merge.slot_of(FLOW, 11), False) == 1
    assert merge.flows[FLOW].base == 10
    assert merge.claimed_count[FLOW] == 2
    # The slot is free again, so a later copy inside the window is taken.
    assert feed(merge, [(1, 11, 1)])[0].kind == m.ACCEPT


def test_egress_free_advances_base_as_serial_maximum():
    merge = setup()
    feed(merge, [(0, 65535, 1), (0, 0, 1), (0, 1, 1)])
    merge.free(FLOW, 0, merge.slot_of(FLOW, 0), True)
    assert merge.flows[FLOW].base == 1
    merge.free(FLOW, 0xFFFFFFFF, merge.slot_of(FLOW, 65535), True)
    assert merge.flows[FLOW].base == 1
    assert feed(merge, [(1, 65535, 1)])[0].kind == m.LATE


def test_word_free_clears_claims_and_keeps_base():
    merge = setup()
    feed(merge, [(0, seq, 1) for seq in range(20, 24)])
    slots = [merge.slot_of(FLOW, seq) for seq in range(20, 24)]
    mask = sum(1 << (slot % 64) for slot in slots) | 1 << 63
    assert merge.free_word(FLOW, slots[0] // 64, mask) == 4
    assert merge.claimed_count[FLOW] == 0
    assert merge.flows[FLOW].base == 20


def test_free_of_an_unclaimed_slot_changes_no_count():
    merge = setup()
    feed(merge, [(0, 30, 1)])
    assert merge.free(FLOW, 31, merge.slot_of(FLOW, 31), True) == 0
    assert merge.claimed_count[FLOW] == 1
    assert merge.flows[FLOW].base == 32


# =============================================================================
# Too-far candidates and run length
# =============================================================================

def held_ring(merge):
    """Packet 100 waits in the regulator; 101 to 113 are written, so B = 100 and H = 113."""
    feed(merge, [(0, seq, 1) for seq in range(100, 114)])
    state = merge.flows[FLOW]
    assert (state.base, state.high) == (100, 113)


def test_too_far_near_high_is_no_candidate():
    merge = setup(ring_log=4, resync_k=2)
    held_ring(merge)
    ahead = feed(merge, [(0, 116, 1), (0, 117, 1)], now=100)
    assert [decision.kind for decision in ahead] == [m.TOO_FAR, m.TOO_FAR]
    assert not any(decision.resync for decision in ahead)
    assert not merge.flows[FLOW].prev_valid and merge.flows[FLOW].runs == [None, None]
    lagging = feed(merge, [(1, 114, 1), (1, 115, 1)], now=200)
    assert [decision.kind for decision in lagging] == [m.ACCEPT, m.ACCEPT]
    assert [decision.ext for decision in lagging] == [114, 115]


def test_too_far_candidate_bound_is_n_above_high():
    merge = setup(ring_log=4, resync_k=2)
    feed(merge, [(0, 100, 1), (0, 101, 1)])
    near = feed(merge, [(0, 116, 1)], now=10)[0]
    assert near.kind == m.TOO_FAR and merge.flows[FLOW].runs[0] is None
    far = feed(merge, [(0, 117, 1)], now=20)[0]
    assert far.kind == m.TOO_FAR and merge.flows[FLOW].runs[0] == m.Run(1, 117, 1)


def test_too_far_non_candidate_leaves_run_untouched():
    merge = setup(ring_log=4, resync_k=2)
    held_ring(merge)
    decisions = feed(merge, [(0, 200, 1), (0, 117, 1), (0, 201, 1)], now=100)
    assert [decision.kind for decision in decisions[:2]] == [m.TOO_FAR, m.TOO_FAR]
    assert not decisions[1].resync
    assert decisions[2].resync and decisions[2].ext == 115


def test_new_ssrc_and_far_late_stay_candidates_near_high():
    merge = setup(ring_log=4, resync_k=2)
    held_ring(merge)
    restart = feed(merge, [(0, 7, 2), (0, 8, 2)], now=100)
    assert restart[1].resync and restart[1].ext == 115
    merge = setup(ring_log=4, resync_k=2, leg_holdoff=50)
    held_ring(merge)
    late = feed(merge, [(1, 83, 1), (1, 84, 1)], now=100)
    assert late[0].kind == m.LATE and late[1].resync and late[1].ext == 115


def test_run_length_is_capped_by_ring_size():
    merge = setup(ring_log=2, resync_k=6)
    feed(merge, [(0, 10, 1)])
    release_all(merge)
    decisions = feed(merge, [(0, 50, 2), (0, 51, 2), (0, 52, 2), (0, 53, 2)], now=10)
    assert [decision.resync for decision in decisions] == [False, False, False, True]
    assert decisions[3].kind == m.ACCEPT and decisions[3].ext == 14


def test_ring_of_one_resyncs_on_first_candidate():
    merge = setup(ring_log=0, resync_k=3)
    feed(merge, [(0, 10, 1)])
    release_all(merge)
    decision = feed(merge, [(0, 70, 2)], now=10)[0]
    assert decision.resync and decision.kind == m.ACCEPT and decision.ext == 11


# =============================================================================
# Restart of an empty flow at a resync
# =============================================================================

def window_never_played(merge):
    """9 read, so B = 10. 10 to 12 lost, 13 accepted and its write failed."""
    feed(merge, [(0, 9, 1)])
    merge.free(FLOW, 9, merge.slot_of(FLOW, 9), True)
    feed(merge, [(0, 13, 1)], now=10)
    merge.free(FLOW, 13, merge.slot_of(FLOW, 13), False)
    state = merge.flows[FLOW]
    assert (state.base, state.high, merge.claimed_count[FLOW]) == (10, 13, 0)


def test_empty_flow_restarts_at_resync():
    merge = setup(ring_log=2, resync_k=2)
    window_never_played(merge)
    decisions = feed(merge, [(0, seq, 1) for seq in range(14, 20)], now=100)
    assert [decision.kind for decision in decisions[:4]] == [m.TOO_FAR] * 4
    assert [decision.resync for decision in decisions[:4]] == [False] * 4
    restart = decisions[4]
    assert restart.kind == m.ACCEPT and restart.start and restart.resync and restart.ext == 15
    assert decisions[5].kind == m.ACCEPT and not decisions[5].start and decisions[5].ext == 16
    state = merge.flows[FLOW]
    assert (state.base, state.high, state.leg_high) == (15, 16, [16, None])

    # The copy of the run's first packet is below the new base, the restart's a duplicate
    copies = feed(merge, [(1, 17, 1), (1, 18, 1)], now=200)
    assert [decision.kind for decision in copies] == [m.LATE, m.DUPLICATE]
    assert merge.flows[FLOW].runs[1] is None


def test_resync_beyond_window_stands_while_a_slot_is_held():
    merge = setup(ring_log=2, resync_k=2)
    feed(merge, [(0, 10, 1), (0, 13, 1)])
    merge.free(FLOW, 13, merge.slot_of(FLOW, 13), False)
    held = feed(merge, [(0, seq, 5) for seq in range(900, 905)], now=100)
    assert [decision.kind for decision in held] == [m.CANDIDATE] + [m.TOO_FAR] * 4
    assert [decision.ext for decision in held if decision.resync] == [15, 15]
    assert not any(decision.start for decision in held)
    state = merge.flows[FLOW]
    assert (state.base, state.high, state.ssrc) == (10, 13, 5)

    # 10 is read, the flow is empty, and the next resync restarts it
    merge.free(FLOW, 10, merge.slot_of(FLOW, 10), True)
    later = feed(merge, [(0, seq, 5) for seq in range(905, 909)], now=200)
    assert [decision.kind for decision in later] == [m.TOO_FAR, m.TOO_FAR, m.ACCEPT, m.ACCEPT]
    assert later[2].start and later[2].resync and later[2].ext == 15
    assert later[3].ext == 16 and merge.flows[FLOW].base == 15


def test_in_window_resync_of_an_empty_flow_is_no_restart():
    merge = setup(ring_log=4, resync_k=2)
    feed(merge, [(0, 10, 1)])
    release_all(merge)
    decision = feed(merge, [(0, 70, 2), (0, 71, 2)], now=10)[1]
    assert decision.kind == m.ACCEPT and decision.resync and not decision.start
    assert decision.ext == 12 and merge.flows[FLOW].base == 11
