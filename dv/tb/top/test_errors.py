# =============================================================================
# test_errors.py : memory errors, backpressure and deletion under stall
# =============================================================================

import cocotb
from cocotbext.axi.constants import AxiResp

from env import stall_pattern, window_pattern
from scoreboard import check_all, run_schedule
from sps_model import params as p
from sps_model.counters import Flow, Global, Group
from test_datapath import start
from traffic import make_flow, paced, spaced


async def irq_status(registers):
    return await registers.get("IRQ_STATUS")


def rtp_seq(frame_data):
    offset = 18 if frame_data[12:14] == b"\x81\x00" else 14
    return int.from_bytes(frame_data[offset + 30:offset + 32], "big")


# =============================================================================
# Error responses
# =============================================================================

@cocotb.test()
async def write_error_responses(dut):
    """Errored writes are counted, interrupt, are never sent and free their slots."""
    flows = [make_flow(flow) for flow in (60, 61)]
    env, registers, scoreboard = await start(dut, flows)
    errored = {3, 4, 11, 20, 37}
    env.faults.write_error = lambda address, index: AxiResp.SLVERR if index in errored else None
    schedule = paced(flows, 25, 60, env.cycle + 50, skew=(0, 30))
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)

    assert await registers.counter(Group.GLOBAL, Global.WRITE_ERROR) == len(errored)
    discarded = [await registers.counter(Group.FLOW, Flow.DISCARDED, 0, flow.flow)
                 for flow in flows]
    expected = [scoreboard.model.counters.get(Group.FLOW, Flow.DISCARDED, 0, flow.flow)
                for flow in flows]
    assert discarded == expected, (discarded, expected)
    assert sum(discarded) == len(errored)
    assert await irq_status(registers) & (1 << p.IRQ_WRITE_ERROR)

    # Every slot comes back, so the flows drain after a disable
    for flow in flows:
        await registers.flow_command(flow.flow, p.FLOW_DISABLE)
        assert await registers.wait_idle(flow.flow), f"flow {flow.flow} stays busy"


@cocotb.test()
async def read_error_responses(dut):
    """Read errors drop the packet, count and interrupt, and still free the slot."""
    flows = [make_flow(flow) for flow in (62, 63)]
    env, registers, scoreboard = await start(dut, flows)
    await registers.set("IRQ_MASK", 1 << p.IRQ_READ_ERROR)
    errored = {2, 9, 10, 31}
    env.faults.read_error = lambda address, index: AxiResp.DECERR if index in errored else None
    schedule = paced(flows, 25, 60, env.cycle + 50, skew=(0, 30))
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)

    assert await registers.counter(Group.GLOBAL, Global.READ_ERROR) == len(errored)
    sent = sum([await registers.counter(Group.FLOW, Flow.TX_PACKETS, 0, flow.flow)
                for flow in flows])
    assert sent == 50 - len(errored), sent
    assert len(env.tx) == sent
    assert await irq_status(registers) & (1 << p.IRQ_READ_ERROR)
    assert int(dut.irq_o.value) == 1
    for flow in flows:
        await registers.flow_command(flow.flow, p.FLOW_DISABLE)
        assert await registers.wait_idle(flow.flow), f"flow {flow.flow} stays busy"


@cocotb.test()
async def exclusive_okay_is_success(dut):
    """Writes and reads answered EXOKAY are successes: nothing dropped, counted or raised."""
    flows = [make_flow(flow) for flow in (58, 59)]
    env, registers, scoreboard = await start(dut, flows)
    await registers.set("IRQ_MASK", 1 << p.IRQ_WRITE_ERROR | 1 << p.IRQ_READ_ERROR)
    env.faults.write_error = lambda address, index: AxiResp.EXOKAY if index % 2 else None
    env.faults.read_error = lambda address, index: AxiResp.EXOKAY if index % 3 else None
    schedule = paced(flows, 20, 60, env.cycle + 50, skew=(0, 30))
    await run_schedule(env, spaced(schedule))

    # The monitor has already checked every read against an OKAY or EXOKAY write
    scoreboard.run_model()
    scoreboard.check_delivery()
    scoreboard.check_port_conformance()
    await scoreboard.check_counters(registers)
    scoreboard.finish()
    assert len(env.tx) == 40, f"{len(env.tx)} of 40 frames sent"
    assert sum(burst.resp == AxiResp.EXOKAY for burst in env.aw) >= 15
    assert sum(burst.resp == AxiResp.EXOKAY for burst in env.ar) >= 20
    assert await registers.counter(Group.GLOBAL, Global.WRITE_ERROR) == 0
    assert await registers.counter(Group.GLOBAL, Global.READ_ERROR) == 0
    assert not await irq_status(registers) & (1 << p.IRQ_WRITE_ERROR | 1 << p.IRQ_READ_ERROR)
    assert not int(dut.irq_o.value)


# =============================================================================
# Transmit backpressure
# =============================================================================

@cocotb.test()
async def tready_backpressure_patterns(dut):
    """Random and bursty tready stalls without a launch hold: nothing lost or late."""
    flows = [make_flow(flow, payload=70 + 40 * index) for index, flow in enumerate((64, 65, 66))]
    env, registers, scoreboard = await start(dut, flows, egress_latency=0)
    patterns = [stall_pattern(0.5, 3), stall_pattern(0.3, 4, burst=7), stall_pattern(0.8, 5)]
    schedule = []
    cycle = env.cycle + 50
    for pattern in patterns:
        part = paced(flows, 12, 40, cycle, skew=(0, 20))
        schedule += part
        cycle = part[-1][0] + 40
    env.tx_stall = patterns[0]
    tasks = cocotb.start_soon(run_schedule(env, spaced(schedule), drain_ns=10_000))
    for pattern in patterns[1:]:
        await env.wait_cycles(12 * 3 * 40)
        env.tx_stall = pattern
    await tasks
    env.tx_stall = None
    await env.wait_cycles(2000)
    await check_all(env, scoreboard, registers, conformance=False)
    for flow in flows:
        assert await registers.counter(Group.FLOW, Flow.LATE_LAUNCH, 0, flow.flow) == 0


@cocotb.test()
async def tready_stall_across_launch_times(dut):
    """tready held low across five launch times gives exactly five late launches."""
    flow = make_flow(67, payload=100)
    env, registers, scoreboard = await start(dut, [flow], egress_latency=1500)
    await registers.set("IRQ_MASK", 1 << p.IRQ_LATE_LAUNCH)
    interval = 240
    task = cocotb.start_soon(run_schedule(env, paced([flow], 24, interval, env.cycle + 50),
                                          drain_ns=10_000))

    # Launches before the stall are on time, one interval apart
    assert await env.wait_until(lambda: len(env.tx) >= 4, 40_000)
    launches = [frame.first_cycle for frame in env.tx[:4]]
    assert all(later - earlier in (interval - 1, interval, interval + 1)
               for earlier, later in zip(launches, launches[1:])), launches
    stall_start = launches[3] + 4 * interval + interval // 2
    env.tx_stall = window_pattern(stall_start - env.cycle, 5 * interval)
    await task
    env.tx_stall = None
    await check_all(env, scoreboard, registers, conformance=False)

    stall_end = stall_start + 5 * interval
    inside = [frame for frame in env.tx if stall_start <= frame.first_cycle <= stall_end + 40]
    assert len(inside) == 5, [frame.first_cycle for frame in env.tx]
    assert await registers.counter(Group.FLOW, Flow.LATE_LAUNCH, 0, 67) == 5
    assert await irq_status(registers) & (1 << p.IRQ_LATE_LAUNCH)


# =============================================================================
# Packet memory backpressure
# =============================================================================

@cocotb.test()
async def dram_ready_stalls(dut):
    """awready, wready and arready stalls delay but lose nothing."""
    flows = [make_flow(flow, payload=70 + 200 * index, delay=8_000)
             for index, flow in enumerate((68, 69, 70, 71))]
    env, registers, scoreboard = await start(dut, flows)
    env.memory.write_if.aw_channel.set_pause_generator(stall_pattern(0.4, 6, burst=5))
    env.memory.write_if.w_channel.set_pause_generator(stall_pattern(0.3, 7, burst=3))
    env.memory.read_if.ar_channel.set_pause_generator(stall_pattern(0.5, 8, burst=9))
    schedule = paced(flows, 20, 30, env.cycle + 50, skew=(0, 90))
    await run_schedule(env, spaced(schedule), drain_ns=16_000)
    await check_all(env, scoreboard, registers)


@cocotb.test()
async def flow_deleted_under_write_stall(dut):
    """A flow deleted with packets in flight under awready low, then re-created."""
    flow = make_flow(72, ring_log=5, ring_base=3 * 1024, delay=20_000)
    env, registers, scoreboard = await start(dut, [flow])
    old_ring = range(flow.params.ring_base, flow.params.ring_base + 32)

    # Old stream, with the write address channel stalled from its middle on
    old = paced([flow], 30, 40, env.cycle + 50, skew=(0, 20))
    env.memory.write_if.aw_channel.set_pause_generator(window_pattern(50 + 15 * 40, 1 << 30))
    await run_schedule(env, spaced(old), drain_ns=500)
    old_data = {rtp_seq(frame[2][:]) for frame in old}

    # Delete: keys first, then DISABLE, then release the stall
    for leg in range(2):
        await registers.remove_key(leg, flow.rx_ip, flow.rx_port)
    await registers.set("FLOW_SEL", flow.flow)
    await registers.set("FLOW_CMD", p.FLOW_DISABLE)
    await env.wait_cycles(200)
    env.memory.write_if.aw_channel.clear_pause_generator()
    env.memory.write_if.aw_channel.pause = False
    assert await registers.wait_idle(flow.flow), "deleted flow stays busy"
    assert not (await registers.flow_status(flow.flow)) & 1
    removed_cycle = env.cycle

    # Re-create with a new ring, key and source
    new_params = flow.params.copy(ring_base=5 * 1024, ring_log=5, ssrc=0xABCD0072)
    new_ring = range(new_params.ring_base, new_params.ring_base + 32)
    flow.params = new_params
    flow.rx_port += 1000
    flow.ssrc = 0x4242
    flow.seq = 5000
    await registers.write_params(flow.flow, new_params)
    await registers.flow_command(flow.flow, p.FLOW_ENABLE)
    enabled_cycle = env.cycle
    for leg in range(2):
        await registers.add_key(leg, flow.rx_ip, flow.rx_port, flow.flow)
    new = paced([flow], 20, 60, env.cycle + 50, skew=(0, 30))
    await run_schedule(env, spaced(new), drain_ns=30_000)

    errors = []
    base = scoreboard.config.buf_base
    for burst in env.aw:
        slot = (burst.address - base) // 2048
        seq = int.from_bytes(burst.data[30:32], "big")
        if slot in new_ring and seq in old_data:
            errors.append(f"old packet seq {seq} written to new slot {slot}")
        if slot not in old_ring and slot not in new_ring:
            errors.append(f"write to slot {slot} outside both rings")
        if burst.cycle > removed_cycle and slot in old_ring:
            errors.append(f"write to old slot {slot} after the flow drained")
    for burst in env.ar:
        if burst.cycle > enabled_cycle and (burst.address - base) // 2048 in old_ring:
            errors.append(f"read of old slot at cycle {burst.cycle}")
    after = [frame for frame in env.tx if frame.first_cycle > enabled_cycle]
    seqs = [rtp_seq(frame.data) for frame in after]
    if seqs != list(range(5000, 5020)):
        errors.append(f"port after re-creation carried seq {seqs}")
    assert not env.violations, env.violations[:3]
    assert not errors, errors[:5]
    flushed = await registers.counter(Group.FLOW, Flow.FLUSHED, 0, flow.flow)
    discarded = await registers.counter(Group.FLOW, Flow.DISCARDED, 0, flow.flow)
    before = [frame for frame in env.tx if frame.first_cycle <= enabled_cycle]
    dut._log.info("old stream: %d sent, %d flushed, %d discarded", len(before), flushed, discarded)

    # A packet in the regulator buffer at the disable is dropped without a count
    written_old = len([burst for burst in env.aw if (burst.address - base) // 2048 in old_ring])
    unaccounted = written_old - (len(before) + flushed + discarded)
    assert unaccounted in (0, 1), (len(before), flushed, discarded, written_old)
