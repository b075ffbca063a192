# =============================================================================
# test_ptp_top_matcher.py : matcher counters with the servo disabled
# =============================================================================

import cocotb

from ptp_env import FULL_CTRL, bring_up, finish, run_seed
from sps_ptp_model import frames as f
from sps_ptp_model import parser as p
from sps_ptp_model import regs as r

PARENT_ID = 0x0011_22FF_FE00_0001
PARENT_PORT = 3
OWN_ID = 0x0011_22FF_FE00_0002
OWN_PORT = 1
OWN = OWN_ID << 16 | OWN_PORT


def from_parent(msg_type, seq_id, **fields):
    fields.setdefault("clock_identity", PARENT_ID)
    fields.setdefault("port_number", PARENT_PORT)
    return f.ptp_frame(msg_type, seq_id=seq_id, **fields)


async def configure(env):
    registers = env.registers
    await registers.set(r.PARENT_ID_HI, PARENT_ID >> 32)
    await registers.set(r.PARENT_ID_LO, PARENT_ID & 0xFFFF_FFFF)
    await registers.set(r.PARENT_PORT, PARENT_PORT)
    await registers.set(r.OWN_ID_HI, OWN_ID >> 32)
    await registers.set(r.OWN_ID_LO, OWN_ID & 0xFFFF_FFFF)
    await registers.set(r.OWN_PORT, OWN_PORT)


@cocotb.test()
async def matcher_counters(dut):
    env = await bring_up(dut, run_seed(71), ctrl=FULL_CTRL)
    await configure(env)
    now = 1_000
    sequence = [
        ("rx", from_parent(p.SYNC, 1, two_step=True)),
        ("rx", from_parent(p.FOLLOW_UP, 1, body_sec=now, body_ns=5)),
        ("rx", from_parent(p.FOLLOW_UP, 5, body_sec=now)),
        ("rx", from_parent(p.SYNC, 2, two_step=True)),
        ("rx", from_parent(p.SYNC, 3, two_step=True)),
        ("rx", from_parent(p.FOLLOW_UP, 3, body_sec=0, body_ns=1_000_000_001)),
        ("rx", from_parent(p.SYNC, 4, body_sec=0, body_ns=100)),
        ("tx", f.ptp_frame(p.DELAY_REQ, seq_id=9, clock_identity=OWN_ID, port_number=OWN_PORT)),
        ("rx", from_parent(p.DELAY_RESP, 9, requesting=OWN, body_ns=300)),
        ("rx", from_parent(p.DELAY_RESP, 10, requesting=OWN)),
        ("rx", from_parent(p.SYNC, 6, domain=4)),
        ("rx", f.ptp_frame(p.SYNC, seq_id=7)),
        ("tx", f.ptp_frame(p.DELAY_REQ, seq_id=11, domain=4)),
        ("rx", from_parent(p.DELAY_RESP, 11, requesting=OWN)),
    ]
    for direction, frame in sequence:
        if direction == "rx":
            await env.send_rx(0, frame)
        else:
            await env.send_tx(0, frame)
        await env.cycles(24)
    await finish(env)
    counts = env.core_counts
    assert counts[r.SYNC_SAMPLES] == 2
    assert counts[r.FOLLOW_UP_UNMATCHED] == 1 and counts[r.SYNC_REPLACED] == 1
    assert counts[r.BAD_ORIGIN] == 1 and counts[r.DELAY_SAMPLES] == 1
    assert counts[r.DELAY_RESP_UNMATCHED] == 2


@cocotb.test()
async def stale_epoch_around_a_step(dut):
    """Syncs stamped before a step that reach the matcher after it are stale."""
    env = await bring_up(dut, run_seed(72), ctrl=FULL_CTRL)
    await configure(env)
    registers = env.registers
    await registers.clock_value(0, 100, 0)
    start = env.cycle + 10
    frames = [(start + 2 * index, "rx", 0, from_parent(p.SYNC, index, body_sec=0, body_ns=10), False)
              for index in range(24)]
    frames += [(start + 1 + 2 * index, "tx", 0, f.ptp_frame(p.DELAY_REQ, seq_id=index), False)
               for index in range(24)]
    injection = cocotb.start_soon(env.inject(frames))
    await env.wait_cycle(start + 16)
    await registers.write(r.CLOCK_CMD, r.CMD_STEP)
    await injection
    await env.wait_sources()
    await env.cycles(60)
    await finish(env)
    assert env.core_counts[r.STALE_EPOCH] >= 1
    assert env.core_counts[r.SW_STEPS] == 1
