# =============================================================================
# test_merge.py : directed and random tests of sps_merge
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from merge_env import EGRESS, PLAYOUT, SHAPER, Free, MergeEnv
from merge_ref import DEC_ACCEPT, sext16

SSRC_A = 0x1111_1111
SSRC_B = 0x2222_2222
SSRC_C = 0x3333_3333
MASK32 = 0xFFFF_FFFF


def release_all(env, flow, advance=True):
    """Free every slot of a flow that the unit has accepted so far."""
    for result in env.packet_results():
        dec = result.decision
        if result.item.flow == flow and dec and dec["kind"] == DEC_ACCEPT:
            if dec["slot"] in env.claimed_slots.get(flow, ()):
                env.free(EGRESS, Free(flow, dec["ext_seq"], dec["slot"], advance))


def egress_after(delay, advance=True):
    """Release each accepted packet after a fixed number of cycles."""
    def policy(env, flow, dec):
        env.schedule_free(delay, EGRESS, Free(flow, dec["ext_seq"], dec["slot"], advance))
    return policy


def accepted_exts(env, flow, since=0):
    return [r.decision["ext_seq"] for r in env.packet_results()[since:]
            if r.item.flow == flow and r.decision["kind"] == DEC_ACCEPT]


def outcomes(env, since=0):
    return [env.outcome(r) for r in env.packet_results()[since:]]


# =============================================================================
# Sequence wrap
# =============================================================================


@cocotb.test()
async def wrap_with_legs_apart(dut):
    """The 16-bit sequence wraps while leg 1 is three packets behind leg 0."""
    env = MergeEnv(dut, seed=11)
    await env.start(ring_params=[(3, 128, 6)])
    env.enable(3)
    for seq in range(1000, 1010):
        env.send(3, 0, seq, SSRC_A)
        env.send(3, 1, seq, SSRC_A)

    # New source near the wrap, leg 1 lagging
    new = [(65528 + i) & 0xFFFF for i in range(24)]
    for i in range(len(new) + 3):
        if i < len(new):
            env.send(3, 0, new[i], SSRC_B)
        if i >= 3:
            env.send(3, 1, new[i - 3], SSRC_B)
    await env.drain()

    exts = accepted_exts(env, 3)
    assert sorted(exts) == list(range(1000, 1010 + len(new))), exts
    resyncs = [r for r in env.packet_results() if r.decision["resync"]]
    assert len(resyncs) == 1 and resyncs[0].decision["ext_seq"] == 1011
    late_copy = [r for r in env.packet_results() if r.item.leg == 1 and r.item.seq == 65528]
    assert env.outcome(late_copy[0]) == "accepted"


@cocotb.test()
async def start_below_32bit_wrap(dut):
    """A flow started at sequence 65530 extends to 0xFFFFFFFA and crosses zero."""
    env = MergeEnv(dut, seed=12)
    await env.start(ring_params=[(5, 0, 4)])
    env.auto_free = egress_after(30)
    env.auto_free_flows = {5}
    env.enable(5)
    for i in range(40):
        seq = (65530 + i) & 0xFFFF
        env.send(5, 0, seq, SSRC_A, gap=3)
        env.send(5, 1, seq, SSRC_A)
    await env.drain()
    exts = accepted_exts(env, 5)
    assert exts == [(0xFFFF_FFFA + i) & MASK32 for i in range(40)], [hex(e) for e in exts]
    assert env.packet_results()[0].decision["start"] == 1

    # Serial comparison across the wrap: below B is late, far above is too far
    env.auto_free = None
    since = len(env.packet_results())
    env.send(5, 0, 65533, SSRC_A)
    env.send(5, 0, 200, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["late", "too_far"], outcomes(env, since)


# =============================================================================
# Leg skew
# =============================================================================


@cocotb.test()
async def silent_leg_returns(dut):
    """Leg 1 stops, leg 0 loses three packets, leg 1 returns 30 behind."""
    env = MergeEnv(dut, seed=13)
    await env.start(ring_params=[(7, 1024, 6)])
    env.enable(7)

    # Both legs, then leg 0 alone with the base trailing by about 40
    for seq in range(1000, 1050):
        env.send(7, 0, seq, SSRC_A)
        env.send(7, 1, seq, SSRC_A)
    await env.drain()
    release_all(env, 7)
    await env.drain()
    lost = {1150, 1151, 1152}

    def trail(e, flow, dec):
        old = dec["ext_seq"] - 40
        if old >= 1050 and old not in lost:
            e.schedule_free(0, EGRESS, Free(flow, old, e.model.slot_of(flow, old), True))

    env.auto_free = trail
    env.auto_free_flows = {7}
    for seq in range(1050, 1170):
        if seq not in lost:
            env.send(7, 0, seq, SSRC_A, gap=1)
    await env.drain()
    env.auto_free = None

    # Leg 1 returns: late below the base, duplicates above, and it fills the gap
    since = len(env.packet_results())
    for seq in range(1120, 1170):
        env.send(7, 1, seq, SSRC_A)
    await env.drain()
    got = {r.item.seq: env.outcome(r) for r in env.packet_results()[since:]}
    assert all(got[s] == "late" for s in range(1120, 1130)), got
    assert all(got[s] == "accepted" for s in lost), got
    assert all(got[s] == "duplicate" for s in range(1130, 1170) if s not in lost), got
    first = [r for r in env.packet_results()[since:] if r.item.seq == 1120][0]
    assert first.count["lost"] == 1120 - 1049 - 1
    assert not any(r.decision["resync"] for r in env.packet_results())


@cocotb.test()
async def copies_in_consecutive_cycles(dut):
    """Both legs' copies of each sequence arrive back to back, in either order."""
    env = MergeEnv(dut, seed=14)
    await env.start(ring_params=[(1, 0, 8), (2, 256, 8)])
    env.auto_free = egress_after(60)
    env.auto_free_flows = {1, 2}
    env.enable(1)
    env.enable(2)
    rng = random.Random(14)
    for seq in range(300):
        for flow in (1, 2):
            first = rng.randint(0, 1)
            env.send(flow, first, seq, SSRC_A, gap=1)
            env.send(flow, 1 - first, seq, SSRC_A)
    await env.drain()
    for flow in (1, 2):
        rows = [r for r in env.packet_results() if r.item.flow == flow]
        for a, b in zip(rows[0::2], rows[1::2]):
            assert (env.outcome(a), env.outcome(b)) == ("accepted", "duplicate")
        assert accepted_exts(env, flow) == list(range(300))


# =============================================================================
# Resync
# =============================================================================


@cocotb.test()
async def resync_new_ssrc(dut):
    """A new source resyncs after K packets, and the old source turns stale."""
    env = MergeEnv(dut, seed=15)
    await env.start(ring_params=[(9, 512, 7)])
    env.enable(9)
    for seq in range(2000, 2010):
        env.send(9, 0, seq, SSRC_A)
        env.send(9, 1, seq, SSRC_A)
    since = env.queued_packets()
    env.send(9, 0, 500, SSRC_B)
    env.send(9, 1, 500, SSRC_B)
    env.send(9, 0, 501, SSRC_B)
    env.send(9, 1, 501, SSRC_B)
    env.send(9, 1, 2008, SSRC_A)
    env.send(9, 0, 502, SSRC_B)
    env.send(9, 1, 502, SSRC_B)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["candidate", "candidate", "accepted", "duplicate", "stale", "accepted",
                   "duplicate"], got
    resync = env.packet_results()[since + 2]
    assert resync.decision["resync"] == 1 and resync.decision["ext_seq"] == 2011
    assert resync.count["resync"] == 1


@cocotb.test()
async def resync_same_ssrc_case1(dut):
    """N = 64, K = 2, H = 1000, B = 1001, both legs lose 100 and carry on."""
    env = MergeEnv(dut, seed=16)
    await env.start(ring_params=[(4, 64, 6)])
    env.enable(4)
    for seq in range(990, 1001):
        env.send(4, 0, seq, SSRC_A)
        env.send(4, 1, seq, SSRC_A)
    await env.drain()
    release_all(env, 4)
    await env.drain()

    since = len(env.packet_results())
    for seq in range(1101, 1120):
        env.send(4, 0, seq, SSRC_A)
        env.send(4, 1, seq, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got[:4] == ["too_far", "too_far", "accepted", "duplicate"], got
    assert got[4:] == ["accepted", "duplicate"] * 17, got
    assert accepted_exts(env, 4, since) == list(range(1002, 1020))

    # Old copies just below the resync point are stale, not candidates. The
    # sequence test ignores the SSRC, so a third source there is stale too.
    since = len(env.packet_results())
    env.send(4, 1, 999, SSRC_A)
    env.send(4, 1, 1000, SSRC_A)
    env.send(4, 0, 998, SSRC_C)
    await env.drain()
    assert outcomes(env, since) == ["stale", "stale", "stale"], outcomes(env, since)


@cocotb.test()
async def stale_expiry_case2(dut):
    """Both stale tests stop once the stale window has passed."""
    env = MergeEnv(dut, seed=17, stale_window=4000)
    await env.start(ring_params=[(6, 2048, 6)])
    env.enable(6)
    for seq in range(100, 110):
        env.send(6, 0, seq, SSRC_A)
    env.send(6, 0, 7000, SSRC_B)
    env.send(6, 0, 7001, SSRC_B)
    env.send(6, 1, 108, SSRC_A)
    env.send(6, 1, 109, SSRC_A)
    await env.drain(extra=0)
    got = outcomes(env)
    assert got[-4:] == ["candidate", "accepted", "stale", "stale"], got

    # After the window the old source is a new candidate and can take back
    await env.run_cycles(2200)
    since = len(env.packet_results())
    env.send(6, 1, 110, SSRC_A)
    env.send(6, 1, 111, SSRC_A)
    env.send(6, 1, 112, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["candidate", "accepted", "accepted"], got
    assert env.packet_results()[since + 1].decision["resync"] == 1

    # Same-SSRC resync: old sequences expire from the stale test as well
    since = len(env.packet_results())
    env.send(6, 0, 5000, SSRC_A)
    env.send(6, 0, 5001, SSRC_A)
    env.send(6, 1, 111, SSRC_A)
    await env.drain(extra=0)
    assert outcomes(env, since) == ["too_far", "accepted", "stale"], outcomes(env, since)
    await env.run_cycles(2200)
    since = len(env.packet_results())
    env.send(6, 1, 111, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["late"], outcomes(env, since)


@cocotb.test()
async def lagging_leg_case5(dut):
    """N = 16, K = 2: a leg 40 behind a healthy leg never takes over."""
    env = MergeEnv(dut, seed=18, leg_holdoff=6000)
    await env.start(ring_params=[(8, 16, 4)])
    env.enable(8)
    for seq in range(985, 1001):
        env.send(8, 0, seq, SSRC_A)
    await env.drain()
    for result in env.packet_results():
        if result.decision["ext_seq"] < 991:
            env.free(EGRESS, Free(8, result.decision["ext_seq"], result.decision["slot"], True))
    await env.drain()

    # Leg 1 comes back 40 behind while leg 0 keeps delivering
    env.auto_free = lambda e, flow, dec: e.schedule_free(
        0, EGRESS, Free(flow, (dec["ext_seq"] - 10) & MASK32,
                        e.model.slot_of(flow, (dec["ext_seq"] - 10) & MASK32), True))
    env.auto_free_flows = {8}
    since = len(env.packet_results())
    for i in range(60):
        env.send(8, 0, 1001 + i, SSRC_A, gap=1)
        env.send(8, 1, 961 + i, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert all(env.outcome(r) == "accepted" for r in rows if r.item.leg == 0)
    assert all(env.outcome(r) == "late" for r in rows if r.item.leg == 1)
    assert not any(r.count["resync"] for r in rows)

    # Once leg 0 has been quiet for the holdoff, leg 1's late run resyncs
    env.auto_free = None
    await env.run_cycles(3000)
    since = len(env.packet_results())
    env.send(8, 1, 1021, SSRC_A)
    env.send(8, 1, 1022, SSRC_A)
    env.send(8, 1, 1023, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["accepted"] * 3, got
    assert env.packet_results()[since].count["resync"] == 1


# =============================================================================
# Releases
# =============================================================================


@cocotb.test()
async def free_without_advance_case6(dut):
    """A release with advance = 0 leaves the base, so a retransmission still fits."""
    env = MergeEnv(dut, seed=19)
    await env.start(ring_params=[(10, 4096, 5)])
    env.enable(10)
    for seq in range(100, 111):
        env.send(10, 0, seq, SSRC_A)
    await env.drain()
    slot = {r.decision["ext_seq"]: r.decision["slot"] for r in env.packet_results()}
    env.free(PLAYOUT, Free(10, 105, slot[105], advance=False))
    await env.drain()
    since = len(env.packet_results())
    env.send(10, 1, 103, SSRC_A)
    env.send(10, 1, 105, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["duplicate", "accepted"]

    env.free(EGRESS, Free(10, 105, slot[105], advance=True))
    await env.drain()
    since = len(env.packet_results())
    env.send(10, 1, 104, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["late"]


@cocotb.test()
async def discard_holds_base_t3(dut):
    """N = 16: 100 waits in the shaper, 102 was released past a skipped 101,
    and the late copy of 101 is accepted and then discarded below P."""
    env = MergeEnv(dut, seed=27)
    await env.start(ring_params=[(72, 3072, 4)])
    env.enable(72)
    env.send(72, 0, 100, SSRC_A)
    for seq in range(102, 116):
        env.send(72, 0, seq, SSRC_A)
    env.send(72, 1, 101, SSRC_A)
    await env.drain()
    assert accepted_exts(env, 72) == [100] + list(range(102, 116)) + [101]
    slot = {r.decision["ext_seq"]: r.decision["slot"] for r in env.packet_results()}

    # The discard of 101 leaves B at 100, so 116 is beyond the window rather
    # than an overrun of the slot that 100 still holds
    env.free(PLAYOUT, Free(72, 101, slot[101], advance=False))
    await env.drain()
    since = env.queued_packets()
    env.send(72, 0, 116, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["too_far"], outcomes(env, since)

    # 100 departs and B moves to 101, then 102 departs and B passes 101
    env.free(EGRESS, Free(72, 100, slot[100], True))
    await env.drain()
    since = env.queued_packets()
    env.send(72, 1, 116, SSRC_A)
    env.send(72, 1, 117, SSRC_A)
    await env.drain()
    env.free(EGRESS, Free(72, 102, slot[102], True))
    await env.drain()
    env.send(72, 1, 117, SSRC_A)
    env.send(72, 1, 118, SSRC_A)
    env.send(72, 0, 101, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["accepted", "too_far", "accepted", "accepted", "late"], \
        outcomes(env, since)
    assert [r.decision["slot"] for r in rows[2:4]] == [slot[101], slot[102]]
    assert rows[0].decision["slot"] == slot[100]
    assert env.model.claimed_count[72] == 16


@cocotb.test()
async def free_and_packet_same_word(dut):
    """Releases and claims on one plane word in consecutive cycles, both orders."""
    env = MergeEnv(dut, seed=20)
    await env.start(ring_params=[(20, 0, 4), (21, 16, 4)])
    env.enable(20)
    env.enable(21)
    for seq in range(16):
        env.send(20, 0, seq, SSRC_A)
    for seq in range(8):
        env.send(21, 0, seq, SSRC_B)
    await env.drain()
    slot = {(r.item.flow, r.decision["ext_seq"]): r.decision["slot"] for r in env.packet_results()
            if r.decision["kind"] == DEC_ACCEPT}

    # Release then claim of the same slot one cycle apart
    for ext in range(4):
        env.free(EGRESS, Free(20, ext, slot[(20, ext)], True))
        env.idle(1)
        env.send(20, 1, 16 + ext, SSRC_A)
        await env.drain(extra=2)
    assert outcomes(env)[-4:] == ["accepted"] * 4

    # Claim on one flow, release on the other, same word, both orders
    since = len(env.packet_results())
    env.send(21, 0, 8, SSRC_B)
    env.free(EGRESS, Free(20, 4, slot[(20, 4)], True))
    await env.drain(extra=2)
    env.free(SHAPER, Free(21, 0, slot[(21, 0)], False))
    env.idle(1)
    env.send(21, 0, 9, SSRC_B)
    await env.drain(extra=2)

    # Word release of one flow between claims of the other
    mask = 0
    for ext in range(5, 12):
        mask |= 1 << slot[(20, ext)]
    env.send(21, 1, 8, SSRC_B)
    env.free(PLAYOUT, Free(20, 0, 0, advance=False, word=True, mask=mask))
    env.send(21, 1, 9, SSRC_B, gap=1)
    env.send(21, 0, 10, SSRC_B)
    await env.drain()
    assert outcomes(env, since) == ["accepted", "accepted", "duplicate", "duplicate", "accepted"]
    assert env.model.claimed_count[20] == 8


# =============================================================================
# Commands
# =============================================================================


@cocotb.test()
async def disable_in_mid_traffic(dut):
    """Packets after DISABLE drop as disabled; a word flush clears the flow."""
    env = MergeEnv(dut, seed=21)
    await env.start(ring_params=[(30, 0, 7), (31, 128, 7)])
    env.auto_free = egress_after(80)
    env.auto_free_flows = {31}
    env.enable(30)
    env.enable(31)
    for seq in range(120):
        env.send(30, seq & 1, seq, SSRC_A)
        env.send(31, 0, seq, SSRC_B)
        if seq == 70:
            env.disable(30)
    await env.drain()
    rows = [r for r in env.packet_results() if r.item.flow == 30]
    assert all(env.outcome(r) == "disabled" for r in rows[71:])
    assert all(env.outcome(r) == "accepted" for r in rows[:71])
    assert (int(dut.claimed_o.value) >> 30) & 1 == 1

    env.flush(30)
    await env.drain()
    assert (int(dut.claimed_o.value) >> 30) & 1 == 0
    assert env.model.claimed_count[30] == 0

    # A fresh enable starts the flow again
    since = len(env.packet_results())
    env.enable(30)
    env.send(30, 1, 40000, SSRC_C)
    env.send(30, 0, 40001, SSRC_C)
    await env.drain()
    rows = env.packet_results()[since:]
    assert [r.decision["start"] for r in rows] == [1, 0]
    assert [r.decision["ext_seq"] for r in rows] == [sext16(40000) & MASK32, sext16(40001) & MASK32]


# =============================================================================
# Every decision and counter
# =============================================================================


@cocotb.test()
async def every_decision(dut):
    """Miss, disabled, start, accept, duplicate, overrun, late, too far, stale,
    candidate, resync, loss and out of order."""
    env = MergeEnv(dut, seed=22, resync_k=0)
    await env.start(ring_params=[(40, 0, 2), (41, 64, 6)])
    env.send(40, 0, 1, SSRC_A)
    env.send(77, 0, 1, SSRC_A, hit=False)
    env.enable(40)
    for seq in range(4):
        env.send(40, 0, seq, SSRC_A)
    await env.drain()
    for ext in (1, 2, 3):
        env.free(EGRESS, Free(40, ext, ext, True))
    await env.drain()
    env.send(40, 1, 4, SSRC_A)
    env.send(40, 1, 2, SSRC_A)
    env.send(40, 1, 9, SSRC_A)
    await env.drain()
    assert outcomes(env) == ["disabled", "miss", "accepted", "accepted", "accepted", "accepted",
                             "overrun", "late", "accepted"], outcomes(env)
    resync = env.packet_results()[-1]
    assert resync.decision["resync"] == 1 and resync.count["resync"] == 1

    # Loss and order on one leg; K = 0 acts as 1
    env.cfg["resync_k"] = 2
    env.write_config()
    env.enable(41)
    for seq in (10, 12, 11, 11, 15, 13):
        env.send(41, 0, seq, SSRC_A)
    await env.drain()
    rows = [r for r in env.packet_results() if r.item.flow == 41]
    assert [r.count["lost"] for r in rows] == [0, 1, 0, 0, 2, 0]
    assert [r.count["out_of_order"] for r in rows] == [0, 0, 1, 1, 0, 1]
    assert [env.outcome(r) for r in rows] == ["accepted", "accepted", "accepted", "duplicate",
                                              "accepted", "accepted"]

    # New source below K, then a too-far run, then stale
    since = len(env.packet_results())
    env.send(41, 1, 300, SSRC_B)
    env.send(41, 0, 400, SSRC_A)
    env.send(41, 0, 401, SSRC_A)
    env.send(41, 1, 14, SSRC_A)
    env.send(41, 0, 402, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["candidate", "too_far", "accepted", "stale", "accepted"], \
        outcomes(env, since)


@cocotb.test()
async def window_boundaries(dut):
    """Edges of the window, of late by N and of the stale range, on one leg."""
    env = MergeEnv(dut, seed=25)
    await env.start(ring_params=[(70, 0, 4)])
    env.enable(70)
    for seq in range(100, 116):
        env.send(70, 0, seq, SSRC_A)
    await env.drain()
    release_all(env, 70)
    await env.drain()

    since = env.queued_packets()
    for seq in (131, 132, 116, 115, 101, 99, 100, 131, 116, 115):
        env.send(70, 0, seq, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["accepted", "too_far", "accepted", "late", "late", "late", "too_far", "stale",
                   "stale", "too_far"], got

    # The late run maps 100 to H + K = 133, past B + N = 132, so the resync
    # stands but its packet is dropped
    resync = env.packet_results()[since + 6]
    assert resync.count["resync"] == 1 and resync.decision["resync"] == 0


@cocotb.test()
async def resync_lands_too_far(dut):
    """N = 16, K = 2: a too-far run resyncs while the window is full, so its
    packet maps to H + K at or past B + N and is dropped as too far."""
    env = MergeEnv(dut, seed=26)
    await env.start(ring_params=[(71, 16, 4)])
    env.enable(71)
    for seq in range(16):
        env.send(71, 0, seq, SSRC_A)
    await env.drain()
    slot = {r.decision["ext_seq"]: r.decision["slot"] for r in env.packet_results()}

    # Free the slot of ext 17 with B left at 0, as for an errored write. The
    # run starts at H + N, and 33 maps to 18, too far but below H + N.
    env.free(PLAYOUT, Free(71, 1, slot[1], advance=False))
    await env.drain()
    since = env.queued_packets()
    env.send(71, 0, 31, SSRC_A)
    env.send(71, 0, 32, SSRC_A)
    env.send(71, 0, 33, SSRC_A)
    env.send(71, 1, 15, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far", "too_far", "too_far", "stale"], outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 1, 0, 0]
    assert not any(r.decision["kind"] == DEC_ACCEPT for r in rows)

    # H is still 15, so once B has moved the next resync lands on 17. Each
    # resync empties the legs' highest, so no loss is counted for it.
    for ext in (0, 2):
        env.free(EGRESS, Free(71, ext, slot[ext], True))
    await env.drain()
    since = env.queued_packets()
    env.send(71, 0, 48, SSRC_A)
    env.send(71, 0, 49, SSRC_A)
    env.send(71, 0, 50, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far", "accepted", "accepted"], outcomes(env, since)
    assert rows[1].decision["resync"] == 1 and rows[1].decision["ext_seq"] == 17
    assert rows[2].decision["ext_seq"] == 18
    assert [r.count["lost"] for r in rows[1:]] == [0, 0]
    assert env.model.claimed_count[71] == 15


@cocotb.test()
async def held_base_no_resync(dut):
    """N = 16, K = 2: 100 waits in the shaper with B at 100 and H at 113, so
    leg 0's 116 and 117 are too far without a resync and leg 1's 114 and 115
    are accepted."""
    env = MergeEnv(dut, seed=28)
    await env.start(ring_params=[(73, 3584, 4)])
    env.enable(73)
    env.send(73, 0, 99, SSRC_A)
    await env.drain()
    env.free(EGRESS, Free(73, 99, env.model.slot_of(73, 99), True))
    await env.drain()

    # Leg 0 loses 101, 114 and 115, leg 1 lags
    since = env.queued_packets()
    env.send(73, 0, 100, SSRC_A)
    for seq in range(102, 114):
        env.send(73, 0, seq, SSRC_A)
    env.send(73, 0, 116, SSRC_A)
    env.send(73, 0, 117, SSRC_A)
    env.send(73, 1, 114, SSRC_A)
    env.send(73, 1, 115, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["accepted"] * 13 + ["too_far", "too_far", "accepted", "accepted"], got
    assert accepted_exts(env, 73, since)[-2:] == [114, 115]
    assert not any(r.count["resync"] for r in env.packet_results())

    # 100 and 102 depart, 101 was skipped, and leg 1 fills in
    for ext in (100, 102):
        env.free(EGRESS, Free(73, ext, env.model.slot_of(73, ext), True))
    await env.drain()
    since = env.queued_packets()
    for seq in (116, 117, 118):
        env.send(73, 1, seq, SSRC_A)
    await env.drain()
    assert accepted_exts(env, 73, since) == [116, 117, 118]

    # With B at 107 and H at 118, 134 starts a run, 133 is too far and
    # touches it not, and 135 completes it
    for ext in range(103, 107):
        env.free(EGRESS, Free(73, ext, env.model.slot_of(73, ext), True))
    await env.drain()
    since = env.queued_packets()
    for seq in (134, 133, 135):
        env.send(73, 0, seq, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far", "too_far", "accepted"], outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 0, 1]
    assert rows[2].decision["resync"] == 1 and rows[2].decision["ext_seq"] == 120


@cocotb.test()
async def run_length_at_most_ring(dut):
    """RESYNC_K = 5: a ring of 4 resyncs on the fourth candidate, one of 8 on
    the fifth, and each resync lands in the window."""
    env = MergeEnv(dut, seed=29, resync_k=5)
    await env.start(ring_params=[(74, 3600, 2), (75, 3608, 3)])
    for flow, size in ((74, 4), (75, 8)):
        env.enable(flow)
        for seq in range(10, 10 + size):
            env.send(flow, 0, seq, SSRC_A)
        await env.drain()
        high = 9 + size
        run = min(5, size)
        for ext in range(10, high + 1):
            env.free(EGRESS, Free(flow, ext, env.model.slot_of(flow, ext), True))
        await env.drain()

        # Same source, far above H
        since = env.queued_packets()
        for seq in range(100, 100 + run):
            env.send(flow, 0, seq, SSRC_A)
        await env.drain()
        rows = env.packet_results()[since:]
        assert outcomes(env, since) == ["too_far"] * (run - 1) + ["accepted"], outcomes(env, since)
        assert rows[-1].decision["resync"] == 1
        assert rows[-1].decision["ext_seq"] == high + run
        env.free(EGRESS, Free(flow, high + run, rows[-1].decision["slot"], True))
        await env.drain()

        # New source
        since = env.queued_packets()
        for seq in range(500, 500 + run):
            env.send(flow, 1, seq, SSRC_B)
        await env.drain()
        rows = env.packet_results()[since:]
        assert outcomes(env, since) == ["candidate"] * (run - 1) + ["accepted"], \
            outcomes(env, since)
        assert rows[-1].decision["ext_seq"] == high + 2 * run


# =============================================================================
# Restart of an empty flow
# =============================================================================


async def stopped_flow(env, flow):
    """N = 4, K = 2: B moves to 10, 10 to 12 are lost on both legs and 13 is
    accepted, so H = 13 = B + N - 1."""
    env.enable(flow)
    env.send(flow, 0, 9, SSRC_A)
    await env.drain()
    env.free(EGRESS, Free(flow, 9, env.designer.slot_of(flow, 9), True))
    await env.drain()
    env.send(flow, 0, 13, SSRC_A)
    env.send(flow, 1, 13, SSRC_A)
    await env.drain()
    return Free(flow, 13, env.designer.slot_of(flow, 13), advance=False)


def flow_totals(env, flow, names=("accepted", "too_far", "resync", "late", "duplicate")):
    rows = [r for r in env.packet_results() if r.item.flow == flow]
    return {name: sum(r.count[name] for r in rows) for name in names}


@cocotb.test()
async def restart_empty_flow_u2(dut):
    """N = 4, K = 2: the write of 13 fails, so its FREE comes back without
    advance and the flow holds nothing. 14 to 17 are too far and the resync
    on 18 restarts the flow at B = H = 15."""
    env = MergeEnv(dut, seed=30)
    await env.start(ring_params=[(80, 3700, 2)])
    failed = await stopped_flow(env, 80)
    env.free(PLAYOUT, failed)
    await env.drain()

    since = env.queued_packets()
    for seq in range(14, 19):
        env.send(80, 0, seq, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far"] * 4 + ["accepted"], outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 0, 0, 0, 1]
    restart = rows[-1].decision
    assert (restart["start"], restart["resync"], restart["ext_seq"]) == (1, 1, 15), restart
    assert rows[-1].count["lost"] == 0

    # The new window is [15, 19), and leg 1's copies of the run are late
    since = env.queued_packets()
    for seq in (19, 20, 21):
        env.send(80, 0, seq, SSRC_A)
    env.send(80, 1, 17, SSRC_A)
    env.send(80, 1, 16, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["accepted"] * 3 + ["late", "late"], outcomes(env, since)
    assert accepted_exts(env, 80, since) == [16, 17, 18]
    assert not any(r.decision["start"] for r in env.packet_results()[since:])
    assert flow_totals(env, 80) == dict(accepted=6, too_far=4, resync=1, late=2, duplicate=1)
    assert env.designer.claimed_count[80] == 4


@cocotb.test()
async def restart_after_held_slot(dut):
    """As the U2 case, but 13 still holds its slot: the resync on 18 stands
    and drops its packet, and once 13 is freed the next run restarts."""
    env = MergeEnv(dut, seed=31)
    await env.start(ring_params=[(81, 3704, 2)])
    held = await stopped_flow(env, 81)

    since = env.queued_packets()
    for seq in range(14, 19):
        env.send(81, 0, seq, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far"] * 5, outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 0, 0, 0, 1]

    # The new mapping puts 18 at 15, so 19 at 16 is within N of H and no
    # candidate. 20 and 21 form the next run.
    env.free(PLAYOUT, held)
    await env.drain()
    since = env.queued_packets()
    for seq in range(19, 23):
        env.send(81, 0, seq, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["too_far", "too_far", "accepted", "accepted"], \
        outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 0, 1, 0]
    assert (rows[2].decision["start"], rows[2].decision["resync"]) == (1, 1)
    assert accepted_exts(env, 81, since) == [15, 16]
    assert flow_totals(env, 81) == dict(accepted=4, too_far=7, resync=2, late=0, duplicate=1)


@cocotb.test()
async def restart_by_late_run(dut):
    """A late run of leg 1, with leg 0 quiet for the holdoff, resyncs the
    stopped flow and maps 6 to H + K = 15, so the empty flow restarts."""
    env = MergeEnv(dut, seed=35, leg_holdoff=3000)
    await env.start(ring_params=[(88, 3736, 2)])
    failed = await stopped_flow(env, 88)
    env.free(PLAYOUT, failed)
    await env.drain()
    await env.run_cycles(1600)

    since = env.queued_packets()
    for seq in (5, 6, 7):
        env.send(88, 1, seq, SSRC_A)
    await env.drain()
    rows = env.packet_results()[since:]
    assert outcomes(env, since) == ["late", "accepted", "accepted"], outcomes(env, since)
    assert [r.count["resync"] for r in rows] == [0, 1, 0]
    assert (rows[1].decision["start"], rows[1].decision["resync"]) == (1, 1)
    assert accepted_exts(env, 88, since) == [15, 16]


@cocotb.test()
async def restart_held_by_free_in_flight(dut):
    """The FREE of 13 is admitted 1 to 8 cycles before the resync packet 18.
    Up to 7 cycles it has not reached the claimed count and the resync
    stands, at 8 the flow restarts."""
    env = MergeEnv(dut, seed=32)
    flows = {distance: 81 + distance for distance in range(1, 9)}
    await env.start(ring_params=[(flow, 3712 + 4 * distance, 2)
                                 for distance, flow in flows.items()])
    for distance, flow in flows.items():
        failed = await stopped_flow(env, flow)

        # The release waits for the first cycle without a packet
        since = env.queued_packets()
        env.free(PLAYOUT, failed)
        for seq in range(14, 18):
            env.send(flow, 0, seq, SSRC_A)
        env.send(flow, 0, 18, SSRC_A, gap=distance)
        await env.drain()
        rows = env.packet_results()[since:]
        got = outcomes(env, since)
        released = [cycle for cycle, free in env.releases if free is failed]
        assert len(released) == 1 and rows[-1].cycle - released[0] == distance
        assert rows[-1].count["resync"] == 1, (distance, got)
        if distance <= 7:
            assert got == ["too_far"] * 5, (distance, got)

            # Nothing in flight now, so the next run restarts
            since = env.queued_packets()
            for seq in (19, 20, 21):
                env.send(flow, 0, seq, SSRC_A)
            await env.drain()
            got = outcomes(env, since)
            assert got == ["too_far", "too_far", "accepted"], (distance, got)
        else:
            assert got == ["too_far"] * 4 + ["accepted"], (distance, got)
        restart = [r for r in env.packet_results() if r.item.flow == flow][-1].decision
        assert (restart["start"], restart["resync"], restart["ext_seq"]) == (1, 1, 15), restart


@cocotb.test()
async def restart_held_by_claim_in_flight(dut):
    """The flow is empty when leg 1's 12 is accepted 1 to 8 cycles before
    the resync packet 18. The claim has not reached the claimed count for
    up to 7 cycles, and the resync stands at every distance."""
    env = MergeEnv(dut, seed=34)
    flows = {distance: 91 + distance for distance in range(1, 9)}
    await env.start(ring_params=[(flow, 3840 + 4 * distance, 2)
                                 for distance, flow in flows.items()])
    for distance, flow in flows.items():
        failed = await stopped_flow(env, flow)
        env.free(PLAYOUT, failed)
        await env.drain()

        since = env.queued_packets()
        for seq in range(14, 18):
            env.send(flow, 0, seq, SSRC_A)
        env.send(flow, 1, 12, SSRC_A)
        env.send(flow, 0, 18, SSRC_A, gap=distance - 1)
        await env.drain()
        rows = env.packet_results()[since:]
        got = outcomes(env, since)
        assert rows[-1].cycle - rows[-2].cycle == distance
        assert got == ["too_far"] * 4 + ["accepted", "too_far"], (distance, got)
        assert rows[-1].count["resync"] == 1, distance
        assert accepted_exts(env, flow, since) == [12]


@cocotb.test()
async def restart_back_to_back(dut):
    """Candidates of the flow in consecutive cycles: the dropped candidate
    just ahead holds no slot, so the resync restarts, and the packets right
    behind the restart see the new window."""
    env = MergeEnv(dut, seed=33)
    await env.start(ring_params=[(90, 3800, 2), (91, 3804, 2)])

    # One leg at line rate
    failed = await stopped_flow(env, 90)
    env.free(PLAYOUT, failed)
    await env.drain()
    since = env.queued_packets()
    for seq in range(14, 22):
        env.send(90, 0, seq, SSRC_A)
    await env.drain()
    assert outcomes(env, since) == ["too_far"] * 4 + ["accepted"] * 4, outcomes(env, since)
    assert accepted_exts(env, 90, since) == [15, 16, 17, 18]
    assert env.packet_results()[since + 4].decision["start"] == 1

    # Both legs interleaved, each copy in the cycle after the other
    failed = await stopped_flow(env, 91)
    env.free(PLAYOUT, failed)
    await env.drain()
    since = env.queued_packets()
    for seq in range(14, 21):
        env.send(91, 0, seq, SSRC_A)
        env.send(91, 1, seq, SSRC_A)
    await env.drain()
    got = outcomes(env, since)
    assert got == ["too_far"] * 8 + ["accepted", "duplicate"] * 3, got
    rows = env.packet_results()[since:]
    assert [r.count["resync"] for r in rows] == [0] * 8 + [1] + [0] * 5
    assert accepted_exts(env, 91, since) == [15, 16, 17]


# =============================================================================
# Reset
# =============================================================================


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset with traffic in flight holds every port, and an event waiting
    when initialization ends is taken in its first cycle."""
    env = MergeEnv(dut, seed=23)
    await env.start(ring_params=[(50, 0, 6)])
    env.auto_free = egress_after(20)
    env.auto_free_flows = {50}
    env.enable(50)
    for seq in range(200):
        env.send(50, seq & 1, seq, SSRC_A)
    await env.run_cycles(150)
    assert env.pending, "reset should meet decisions in flight"

    # Reset with events, releases and decisions in flight
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env._idle_inputs()
    await ReadOnly()
    assert int(dut.event_ready_o.value) == 0
    assert int(dut.dec_valid_o.value) == 0 and int(dut.cnt_valid_o.value) == 0
    assert int(dut.claimed_o.value) == 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.event_ready_o.value) == 0 and int(dut.dec_valid_o.value) == 0
        assert int(dut.free_egress_ready_o.value) == 0
    await FallingEdge(dut.clk_i)

    # An enable and a packet wait for the end of initialization
    fresh = MergeEnv(dut, seed=24)
    fresh.now = env.now
    fresh.cycle = env.cycle
    fresh.write_config()
    fresh.enable(51)
    fresh.send(51, 0, 7, SSRC_A)
    fresh.free(EGRESS, Free(51, 0, 0, True))
    dut.rst_ni.value = 1
    first_ready = None
    for cycles in range(700):
        await fresh._cycle()
        if int(dut.init_done_o.value):
            first_ready = cycles
            break
        assert not fresh.results and fresh.presented is not None
        assert int(dut.free_egress_ready_o.value) == 0
    assert first_ready is not None and len(fresh.results) == 1
    await fresh.drain()
    assert [r.expected.kind for r in fresh.results] == [2, DEC_ACCEPT]
    assert fresh.results[1].decision["start"] == 1


# =============================================================================
# Random two-leg traffic
# =============================================================================


class Sender:
    """One flow's RTP source with a restart now and then."""

    def __init__(self, rng, flow):
        self.rng = rng
        self.flow = flow
        self.seq = rng.getrandbits(16)
        self.ssrc = rng.getrandbits(32)

    def next(self):
        if self.rng.random() < 0.01:
            if self.rng.random() < 0.5:
                self.ssrc = self.rng.getrandbits(32)
            self.seq = self.rng.getrandbits(16)
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        return seq, self.ssrc


def release_policy(env, flow, dec):
    rng = env.rng
    pick = rng.random()
    delay = rng.randint(20, 300)
    if pick < 0.85:
        env.schedule_free(delay, EGRESS, Free(flow, dec["ext_seq"], dec["slot"], True))
    elif pick < 0.97:
        env.schedule_free(delay, PLAYOUT, Free(flow, dec["ext_seq"], dec["slot"], False))
    else:
        env.schedule_free(delay, SHAPER, Free(flow, dec["ext_seq"], dec["slot"], False))


def two_leg_stream(env, rng, senders, packets):
    """Queue both legs' copies, each leg with its own loss, reordering and lag,
    joined round robin as the lookup does."""
    legs = [[], []]
    for _ in range(packets):
        sender = rng.choice(senders)
        seq, ssrc = sender.next()
        for leg in (0, 1):
            if rng.random() < 0.05:
                continue
            copies = 2 if rng.random() < 0.01 else 1
            legs[leg].extend([(sender.flow, seq, ssrc)] * copies)
    for queue in legs:
        for i in range(len(queue) - 1):
            if rng.random() < 0.03:
                queue[i], queue[i + 1] = queue[i + 1], queue[i]
    lag = rng.randint(0, 40)
    legs[1] = [None] * lag + legs[1]
    position = [0, 0]
    turn = 0
    while position[0] < len(legs[0]) or position[1] < len(legs[1]):
        for leg in (turn, 1 - turn):
            if position[leg] < len(legs[leg]):
                item = legs[leg][position[leg]]
                position[leg] += 1
                if item is not None:
                    flow, seq, ssrc = item
                    env.send(flow, leg, seq, ssrc, gap=rng.choice([0, 0, 0, 1, 2]),
                             hit=rng.random() >= 0.01)
                break
        turn = 1 - turn


async def random_traffic(dut, seed, packets, resync_k):
    rng = random.Random(seed)
    env = MergeEnv(dut, seed=seed, resync_k=resync_k, stale_window=20_000, leg_holdoff=3000)
    flows = [(60, 0, 8), (61, 512, 9), (62, 1024, 6), (63, 1088, 4), (64, 2048, 10),
             (65, 4096, 5)]
    await env.start(ring_params=flows)
    env.auto_free = release_policy
    env.auto_free_flows = {f for f, _, _ in flows}
    env.pop_chance = 0.6
    env.free_chance = 0.8
    senders = [Sender(rng, f) for f, _, _ in flows]
    for flow, _, _ in flows:
        env.enable(flow)
    two_leg_stream(env, rng, senders, packets)
    await env.drain(limit=2_000_000)

    # Delete and re-create one flow as software does, then more traffic
    flow = rng.choice(flows)[0]
    env.disable(flow)
    await env.drain()
    env.flush(flow)
    await env.drain()
    assert (int(dut.claimed_o.value) >> flow) & 1 == 0
    env.enable(flow)
    two_leg_stream(env, rng, senders, packets // 2)
    await env.drain(limit=2_000_000)

    # Every slot back, every flag low
    env.auto_free = None
    for flow, _, _ in flows:
        env.flush(flow)
    await env.drain()
    assert int(dut.claimed_o.value) == 0
    assert all(c == 0 for c in env.model.claimed_count)
    seen = set(outcomes(env))
    resyncs = sum(r.count["resync"] for r in env.packet_results())
    dut._log.info("seed %d: K %d, %d events, %d resyncs, outcomes %s, latency %d..%d, "
                  "credit stalls %d", seed, env.cfg["resync_k"], len(env.results), resyncs,
                  sorted(seen), env.min_latency, env.max_latency, env.credit_stalls)
    assert {"accepted", "duplicate", "late", "miss", "overrun"} <= seen, seen
    assert resyncs > 0
    if resync_k > 1:
        assert {"too_far", "candidate"} <= seen, seen


@cocotb.test()
async def random_two_legs_seed1(dut):
    await random_traffic(dut, 1, 4000, resync_k=2)


@cocotb.test()
async def random_two_legs_seed2(dut):
    await random_traffic(dut, 2, 4000, resync_k=3)


@cocotb.test()
async def random_two_legs_seed3(dut):
    await random_traffic(dut, 3, 4000, resync_k=1)
