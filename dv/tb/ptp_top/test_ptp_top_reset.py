# =============================================================================
# test_ptp_top_reset.py : reset in mid-frame and the first cycle after reset
# =============================================================================

import cocotb

from ptp_env import FULL_CTRL, PORTS, bring_up, finish, run_seed
from ptp_traffic import Mix
from sps_ptp_model import parser as p
from sps_ptp_model import ports as pc
from sps_ptp_model import regs as r


@cocotb.test()
async def outputs_in_power_up_reset(dut):
    """Every ready and valid output, irq_o, the pulses and the times are low in reset."""
    env = await bring_up(dut, run_seed(51))
    await finish(env, power_up=True)


@cocotb.test()
async def reset_mid_frame_every_port(dut):
    """Reset with a frame in flight on every tap and at every transmit input and output."""
    env = await bring_up(dut, run_seed(52), ctrl=FULL_CTRL | r.ONE_STEP)
    mix = Mix(run_seed(52))
    long_frames = {}
    for port in range(PORTS):
        long_frames[port] = mix.ptp(msg_type=p.PDELAY_REQ, transport=p.UDP_IPV4, pad_to=600)
        await env.send_rx(port, long_frames[port] + bytes(900))
        await env.send_tx(port, long_frames[port])
        await env.send_tx(port, mix.ptp(msg_type=p.DELAY_REQ, pad_to=300))
    await env.cycles(4 + env.random.randrange(3))
    await env.reset(cycles=6)
    first = env.first_cycle_after_reset()

    # The sources were not reset, so they finish their frames into the core
    await env.wait_sources()
    await env.cycles(20)
    registers = env.registers
    for port in range(PORTS):
        await registers.port_ctrl(port, FULL_CTRL | r.ONE_STEP)
    sent = {}
    for port in range(PORTS):
        sent[port] = mix.ptp(msg_type=p.DELAY_REQ, transport=p.UDP_IPV4, seq_id=77)
        await env.send_rx(port, sent[port])
        await env.send_tx(port, sent[port])
        await env.send_tx(port, mix.ptp(msg_type=p.SYNC, two_step=True))
    await finish(env)
    for port in range(PORTS):
        outputs = [frame for frame in env.tx_frames(port) if frame.first_cycle >= first]
        assert outputs[0].data == b"\x00" and outputs[0].user, f"port {port}: no abort beat first"
        assert sent[port] in [frame.data for frame in outputs], f"port {port}: frame after reset changed"
        assert env.port_counts[port][pc.TX_RESET_DROP] == 1
        assert env.port_counts[port][pc.RX_EVENT] == 1


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """A read and a write presented in the first cycle after reset are accepted then."""
    env = await bring_up(dut, run_seed(53))
    registers = env.registers
    for index, address in enumerate([r.PPS_WIDTH, r.ID, r.port_register(2, r.PORT_CTRL)]):
        start = env.cycle + 1
        await env.wait_cycle(start)
        dut.rst_ni.value = 0
        await env.wait_cycle(start + 5)
        dut.rst_ni.value = 1
        first = start + 5 + r.RESET_RELEASE_EDGES
        # Queued in the cycle before, the request is driven from the edge that starts the first cycle
        await env.wait_cycle(first - 1)
        if index == 1:
            task = cocotb.start_soon(registers.write(r.PPS_WIDTH, 77))
        else:
            task = cocotb.start_soon(registers.read(address))
        await task
        reads = [item for item in env.trace.read_data if item[0] >= first]
        writes = [cycle for cycle in env.trace.writes if cycle >= first]
        accepted = reads[0][0] if index != 1 else min(writes)
        assert accepted == first, f"request accepted in cycle {accepted}, first cycle after reset {first}"
        await registers.read(r.PPS_WIDTH)
    await env.warm_up()
    await finish(env)


@cocotb.test()
async def external_input_high_across_reset(dut):
    """An input high when reset ends makes no event until it has been low."""
    env = await bring_up(dut, run_seed(54))
    await env.registers.set(r.EXT_CTRL, 3)
    env.ext_level = 3
    dut.ext_event_i.value = 3
    await env.cycles(10)
    await env.reset(cycles=6)
    await env.registers.set(r.EXT_CTRL, 3)
    await env.cycles(40)
    env.ext_level = 0
    dut.ext_event_i.value = 0
    await env.cycles(10)
    await env.ext_pulse(1, env.cycle + 3)
    await env.cycles(20)
    await env.warm_up()
    await finish(env)
    assert len(env.records) == 1
    assert env.records[0][0] >> 16 & 7 == 1
