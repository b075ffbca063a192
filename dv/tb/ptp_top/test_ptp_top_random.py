# =============================================================================
# test_ptp_top_random.py : random traffic, configuration and backpressure
# =============================================================================

import cocotb

from ptp_env import FULL_CTRL, PORTS, bring_up, finish, run_seed, stall_pattern
from ptp_traffic import Mix
from sps_ptp_model import regs as r


async def random_run(dut, offset, frames_per_port, one_step=True):
    seed = run_seed(offset)
    mix = Mix(seed)
    rand = mix.random
    choices = [FULL_CTRL, FULL_CTRL | r.ONE_STEP, r.RX_ENABLE | r.TX_ENABLE | r.UDP_IPV4,
               r.RX_ENABLE | r.TX_ENABLE | r.ETHERNET | r.ONE_STEP, FULL_CTRL & ~r.TX_ENABLE]
    if not one_step:
        choices = [value & ~r.ONE_STEP for value in choices]
    ctrl = [rand.choice(choices) for _ in range(PORTS)]
    env = await bring_up(dut, seed, ctrl=ctrl)
    registers = env.registers
    await registers.set(r.EXT_CTRL, rand.randrange(4))
    await registers.clock_set(rand.getrandbits(48), rand.randrange(10**9), rand.getrandbits(32))
    for port in range(PORTS):
        env.set_ready(port, stall_pattern(rand.choice([0, 0.1, 0.4]), seed + port, burst=rand.randrange(1, 6)))

    async def port_traffic(port, direction):
        for _ in range(frames_per_port):
            frame, error = mix.any()
            if direction == "rx":
                await env.send_rx(port, frame, error)
            else:
                await env.send_tx(port, frame, error)
            await env.cycles(rand.randrange(0, 24))

    reading = [True]

    async def reader():
        while reading[0]:
            await registers.read_record()
            await env.cycles(rand.randrange(0, 40))

    tasks = [cocotb.start_soon(port_traffic(port, direction)) for port in range(PORTS) for direction in ("rx", "tx")]
    reader_task = cocotb.start_soon(reader())
    for index in range(6):
        await env.ext_pulse(index % 2, env.cycle + rand.randrange(20, 200), width=rand.randrange(1, 8))
    await registers.clock_step(0, rand.randrange(10**9))
    for task in tasks:
        await task
    await env.wait_sources()
    await env.wait_tx_drained(limit=50_000)
    reading[0] = False
    await reader_task
    for port in range(PORTS):
        env.set_ready(port, None)
    await env.cycles(40)
    await finish(env)


@cocotb.test()
async def random_traffic_seed_a(dut):
    await random_run(dut, 61, 120)


@cocotb.test()
async def random_traffic_seed_b(dut):
    await random_run(dut, 62, 120)


@cocotb.test()
async def random_traffic_two_step_only(dut):
    await random_run(dut, 63, 120, one_step=False)
