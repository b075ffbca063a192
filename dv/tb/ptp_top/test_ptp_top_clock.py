# =============================================================================
# test_ptp_top_clock.py : clock commands, PPS, periodic output, external events
# =============================================================================

import cocotb

import ptp_env as tb
from ptp_env import PORTS, bring_up, finish, run_seed
from ptp_traffic import Mix
from sps_ptp_model import parser as p
from sps_ptp_model import regs as r
from sps_ptp_model.clock import NS_PER_SEC
from sps_ptp_model.records import SRC_EXT, record_from_words

SEC_MASK = (1 << 48) - 1


def edges(env, bit, start=0):
    """Cycles in which a clock output rises."""
    misc = env.trace.misc
    return [cycle for cycle in range(max(1, start), len(misc))
            if misc[cycle] >> bit & 1 and not misc[cycle - 1] >> bit & 1]


# =============================================================================
# Commands
# =============================================================================

@cocotb.test()
async def set_step_and_snapshot(dut):
    env = await bring_up(dut, run_seed(21))
    registers = env.registers
    mix = Mix(run_seed(21))
    await registers.clock_set(0x0012_3456_789A, 999_999_000, 0x8000_0000)
    for sec, ns, frac in [(0, 500_000_000, 0), (SEC_MASK, 999_999_998, 0x8000_0000), (0, 1_050_000_000, 1),
                          (SEC_MASK - 2, 0, 0), (1, 999_999_999, 0xFFFF_FFFF)]:
        # An operand of 10^9 ns or more is refused
        await registers.clock_value(sec, ns, frac)
        await registers.write(r.CLOCK_CMD, r.CMD_STEP)
        await registers.snapshot()
        await registers.get(r.EPOCH)
        # Traffic stamped around each step
        for port in range(PORTS):
            await env.send_rx(port, mix.ptp(msg_type=p.DELAY_REQ))
        await env.cycles(20)
    await registers.clock_value(5, 1_000_000_100, 0)
    await registers.write(r.CLOCK_CMD, r.CMD_SET)
    await registers.clock_set(5, 100, 0)
    await registers.snapshot()
    await finish(env)
    assert env.core_counts[r.SW_STEPS] == 6
    assert len(edges(env, tb.MISC_STEP)) == 6, "ptp_step_o pulses"


@cocotb.test()
async def frequency_word_and_clamp(dut):
    env = await bring_up(dut, run_seed(22))
    registers = env.registers
    for word in (1000, -5000, 0x7FFF_FFFF):
        await registers.clock_freq(word)
        await env.cycles(50)
    await registers.write(r.FREQ_MAX, 100)
    await env.cycles(50)
    await registers.write(r.FREQ_MAX, (1 << 25) - 1)
    await env.cycles(50)
    await registers.clock_freq(-(1 << 31))
    await env.cycles(50)
    await registers.set(r.NOMINAL_INC_LO, 0x8000_0000)
    await registers.set(r.NOMINAL_INC_HI, 3)
    await env.cycles(50)
    await registers.snapshot()
    await registers.get(r.FREQ)
    await finish(env)


@cocotb.test()
async def pps_output(dut):
    env = await bring_up(dut, run_seed(23))
    registers = env.registers
    await registers.set(r.PPS_WIDTH, 5)
    # Three crossings by the increment, one by a step, one with width zero
    await registers.clock_set(10, NS_PER_SEC - 200)
    await env.cycles(150)
    await registers.clock_set(11, NS_PER_SEC - 2)
    await env.cycles(30)
    await registers.clock_set(12, NS_PER_SEC - 300)
    await registers.clock_step(0, 290)
    await env.cycles(40)
    await registers.set(r.PPS_WIDTH, 0)
    await registers.clock_set(13, NS_PER_SEC - 50)
    await env.cycles(60)
    await registers.set(r.PPS_WIDTH, 48_000)
    await registers.clock_set(14, NS_PER_SEC - 20)
    await env.cycles(100)
    await finish(env)
    assert len(edges(env, tb.MISC_PPS)) == 3


@cocotb.test()
async def periodic_output(dut):
    env = await bring_up(dut, run_seed(24))
    registers = env.registers
    await registers.set(r.IRQ_MASK, 1 << r.IRQ_PEROUT_FIRED | 1 << r.IRQ_PEROUT_DISARMED)
    await registers.clock_set(100, 0)
    await arm(registers, 100, 600, 23, 2, 3, 3)
    await env.cycles(800)
    await registers.set(r.IRQ_STATUS, 0xFF)
    await registers.set(r.PEROUT_CTRL, r.PEROUT_DISARM)
    await registers.get(r.PEROUT_CTRL)
    await env.cycles(30)

    # A period of 1001/30000 s scaled to 1001/30000 us keeps its fraction
    now = await registers.snapshot()
    start = now["ns"] + 400
    await arm(registers, 100, start, 33, 11, 30, 1)
    await env.cycles(700)
    await registers.get(r.PEROUT_CTRL)

    # A step disarms the output; a target in the past fires in every cycle
    await registers.clock_step(0, 10)
    await registers.get(r.PEROUT_CTRL)
    await registers.get(r.IRQ_STATUS)
    await registers.set(r.IRQ_STATUS, 0xFF)
    await arm(registers, 100, 0, 3, 0, 0, 2)
    await env.cycles(100)
    await registers.set(r.PEROUT_CTRL, r.PEROUT_DISARM)
    await env.cycles(20)
    await finish(env)
    assert len(edges(env, tb.MISC_PEROUT)) > 60
    assert env.irq_status >> r.IRQ_PEROUT_DISARMED & 1 == 0


async def arm(registers, sec, ns, period_ns, num, den, width):
    await registers.set(r.PEROUT_SEC_HI, sec >> 32)
    await registers.set(r.PEROUT_SEC_LO, sec & 0xFFFF_FFFF)
    await registers.set(r.PEROUT_NS, ns)
    await registers.set(r.PEROUT_PERIOD_NS, period_ns)
    await registers.set(r.PEROUT_PERIOD_FRAC, den << 16 | num)
    await registers.set(r.PEROUT_WIDTH, width)
    await registers.set(r.PEROUT_CTRL, r.PEROUT_ARM)


# =============================================================================
# External events and corrections
# =============================================================================

@cocotb.test()
async def external_events(dut):
    env = await bring_up(dut, run_seed(25))
    registers = env.registers
    await registers.ext_corrections([(40 << 16) | 0x1234, (-(7 << 16)) & ((1 << 40) - 1)])
    await registers.set(r.IRQ_MASK, 1 << r.IRQ_EXT_EVENT)
    await registers.clock_set(77, NS_PER_SEC - 150)
    await registers.set(r.EXT_CTRL, 1)
    for index in range(6):
        await env.ext_pulse(index % 2, env.cycle + 5, width=3 + index)
        await env.cycles(10)
    await registers.set(r.EXT_CTRL, 3)
    for index in range(6):
        await env.ext_pulse(index % 2, env.cycle + 5, width=2)
        await env.cycles(12)
    both = env.cycle + 5
    pulses = [cocotb.start_soon(env.ext_pulse(index, both)) for index in range(2)]
    for pulse in pulses:
        await pulse
    await env.cycles(20)
    await finish(env)
    records = [record_from_words(words) for words in env.records]
    assert all(record.source == SRC_EXT for record in records)
    assert [record.seq_id for record in records if record.index == 0] == list(range(7))
    assert [record.seq_id for record in records if record.index == 1] == list(range(4))
    assert env.irq_status >> r.IRQ_EXT_EVENT & 1


@cocotb.test()
async def largest_corrections_next_to_a_second(dut):
    """Ingress and egress corrections of about 2^23 ns carry and borrow one second."""
    env = await bring_up(dut, run_seed(26), corrections=False)
    registers = env.registers
    largest = (1 << 39) - 1
    smallest = (1 << 40) - (1 << 39)
    corrections = [(largest, smallest), (smallest, largest), (largest, largest), (smallest, smallest)]
    for port, (rx, tx) in enumerate(corrections):
        await registers.port_corrections(port, rx, tx)
    mix = Mix(run_seed(26))
    for start in (NS_PER_SEC - (1 << 23) - 40, NS_PER_SEC - 60, (1 << 23) - 30, 10):
        await registers.clock_set(1000, start)
        for _ in range(3):
            for port in range(PORTS):
                frame = mix.ptp(msg_type=p.SYNC, two_step=True)
                await env.send_rx(port, frame)
                await env.send_tx(port, frame)
            await env.cycles(10)
    await finish(env)
    assert len(env.records) == 4 * 3 * 2 * PORTS
