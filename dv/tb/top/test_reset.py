# =============================================================================
# test_reset.py : reset in mid-traffic and the first cycle after reset
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env import WARM_UP_FRAME, Registers
from scoreboard import Scoreboard, check_all, run_schedule
from sps_model import params as p
from sps_model.counters import Group, Rx
from sps_model.lookup import FlowTable
from sps_model.parser import lookup_key
from test_datapath import start
from traffic import make_flow, paced, spaced

OUTPUT_VALIDS = ["tx_axis_tvalid_o", "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_arvalid_o",
                 "s_axil_bvalid_o", "s_axil_rvalid_o", "irq_o"]
INPUT_READIES = ["s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o", "m_axi_bready_o",
                 "m_axi_rready_o"]


def rtp_seq(frame_data):
    offset = 18 if frame_data[12:14] == b"\x81\x00" else 14
    return int.from_bytes(frame_data[offset + 30:offset + 32], "big")


class ResetWatch:
    """Records port activity during reset and the first AXI4-Lite handshakes."""

    def __init__(self, env):
        self.env = env
        self.in_reset = False
        self.errors = []
        self.handshakes = {}
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if self.in_reset:
                for name in OUTPUT_VALIDS + INPUT_READIES:
                    if int(getattr(dut, name).value):
                        self.errors.append(f"cycle {self.env.cycle}: {name} high in reset")
            for channel in ("aw", "w", "ar"):
                if (int(getattr(dut, f"s_axil_{channel}valid_i").value)
                        and int(getattr(dut, f"s_axil_{channel}ready_o").value)):
                    self.handshakes.setdefault(channel, self.env.cycle)


async def reset_with_access(env, watch, cycles=10, access=None):
    """Reset; access(registers) is started while the synchronizer still holds reset."""
    dut = env.dut
    watch.in_reset = True
    watch.handshakes.clear()
    dut.rst_ni.value = 0
    await env.wait_cycles(cycles)
    dut.rst_ni.value = 1
    task = cocotb.start_soon(access()) if access is not None else None
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    env.reset_edge = env.cycle
    watch.in_reset = False
    await FallingEdge(dut.clk_i)
    return task


async def reconfigure(env, config, flows):
    env.table = FlowTable()
    registers = Registers(env)
    await registers.wait_init()
    await registers.configure(config)
    env.ready_cycle = env.cycle
    for flow in flows:
        await registers.write_params(flow.flow, flow.params)
        await registers.flow_command(flow.flow, p.FLOW_ENABLE)
    for flow in flows:
        for leg in range(2):
            await registers.add_key(leg, flow.rx_ip, flow.rx_port, flow.flow)
    await env.play([(env.cycle + 2, leg, WARM_UP_FRAME, False) for leg in range(2)])
    return registers


def forget_traffic(env):
    for observed in (env.aw, env.ar, env.rx, env.tx, env.violations):
        observed.clear()


async def register_values(registers):
    errors = []
    for register in p.REGISTERS:
        value, resp = await registers.read(register.address)
        expected = register.reset
        if register.name in ("LK_HASH01", "LK_HASH23"):
            expected = 0
        if register.name == "STATUS":
            continue
        if resp != 0 or value != expected:
            errors.append(f"{register.name}: {value:#x} resp {resp}, expected {expected:#x}")
    return errors


# =============================================================================
# Testcases
# =============================================================================

@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with traffic in flight; afterwards reset values and only new traffic."""
    flows = [make_flow(flow, delay=1_500, payload=400) for flow in (80, 81, 82)]
    env, registers, scoreboard = await start(dut, flows)
    watch = ResetWatch(env)
    schedule = spaced(paced(flows, 40, 30, env.cycle + 50, skew=(0, 45)))

    # Reset while frames, writes, reads and departures are all in progress
    reset_cycle = schedule[len(schedule) // 2][0] + 3
    traffic = cocotb.start_soon(env.play([item for item in schedule if item[0] < reset_cycle]))
    await env.wait_cycles(reset_cycle - env.cycle)
    busy = {"rx": any(int(getattr(dut, f"rx{leg}_axis_tvalid_i").value) for leg in range(2)),
            "tx": len(env.tx), "writes": len(env.aw), "reads": len(env.ar)}
    dut._log.info("at reset: %s", busy)
    assert busy["tx"] >= 5 and busy["writes"] > busy["reads"], busy
    await reset_with_access(env, watch)
    await traffic
    forget_traffic(env)
    registers = Registers(env)
    errors = await register_values(registers)
    assert not errors, errors
    assert not watch.errors, watch.errors[:5]

    # Re-configure and send a new stream of each flow
    for flow in flows:
        flow.seq = 30000
        flow.ssrc += 0x100
    registers = await reconfigure(env, scoreboard.config, flows)
    scoreboard = Scoreboard(env, scoreboard.config, flows, dut._log)
    scoreboard.ready_cycle = env.ready_cycle
    schedule = paced(flows, 20, 30, env.cycle + 50, skew=(0, 45))
    await run_schedule(env, spaced(schedule))
    await check_all(env, scoreboard, registers)
    old = [rtp_seq(frame.data) for frame in env.tx if rtp_seq(frame.data) < 30000]
    assert not old, f"frames from before the reset: {old[:10]}"
    assert len(env.tx) == 60


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """An AXI4-Lite read and write presented while in reset are taken in the first cycle."""
    flow = make_flow(83)
    env, registers, scoreboard = await start(dut, [flow])
    watch = ResetWatch(env)
    await registers.set("RESYNC_K", 9)
    await registers.set("IRQ_MASK", 0x11)
    answers = {}

    async def read_access():
        answers["read"] = await registers.read(p.REGISTER_BY_NAME["RESYNC_K"].address)

    async def write_access():
        answers["write"] = await registers.write(p.REGISTER_BY_NAME["IRQ_MASK"].address, 0x5A)

    async def both():
        write = cocotb.start_soon(write_access())
        await read_access()
        await write

    task = await reset_with_access(env, watch, access=both)
    await task
    assert not watch.errors, watch.errors[:5]
    first_cycle = env.reset_edge
    assert watch.handshakes.get("ar") == first_cycle, (watch.handshakes, first_cycle)
    assert watch.handshakes.get("aw") == first_cycle, (watch.handshakes, first_cycle)
    assert watch.handshakes.get("w") == first_cycle, (watch.handshakes, first_cycle)
    assert answers["read"] == (2, 0), answers
    assert answers["write"] == 0, answers
    assert await registers.get("IRQ_MASK") == 0x5A


@cocotb.test()
async def frame_in_progress_when_reset_ends(dut):
    """A frame that spans the end of reset is discarded and counted not ready."""
    flow = make_flow(84, payload=1200)
    env, registers, scoreboard = await start(dut, [flow])
    watch = ResetWatch(env)
    config = scoreboard.config
    frame = flow.frame(seq=7, timestamp=0)
    env.rx_source[0].pause = True

    async def begin_frame():
        await env.send_frame(0, frame)
        env.rx_source[0].pause = False
        await env.wait_cycles(4)
        env.rx_source[0].pause = True

    task = await reset_with_access(env, watch, access=begin_frame)
    await task

    # The frame completes once the block is configured and ready
    forget_traffic(env)
    registers = await reconfigure_without_warm_up(env, config, [flow])
    env.rx_source[0].pause = False
    await env.rx_source[0].wait()
    await env.wait_cycles(4000)
    assert not env.tx, "a frame that began in reset was transmitted"
    assert await registers.counter(Group.LEG, Rx.FRAME, 0) == 0
    assert await registers.counter(Group.LEG, Rx.NOT_READY, 0) == 1

    # The next frame of the leg is taken normally
    await env.play([(env.cycle + 2, 0, flow.frame(seq=8, timestamp=10), False)])
    await env.wait_cycles(8000)
    assert await registers.counter(Group.LEG, Rx.FRAME, 0) == 1
    assert len(env.tx) == 1 and rtp_seq(env.tx[0].data) == 8


async def reconfigure_without_warm_up(env, config, flows):
    env.table = FlowTable()
    registers = Registers(env)
    await registers.wait_init()
    await registers.configure(config)
    for flow in flows:
        await registers.write_params(flow.flow, flow.params)
        await registers.flow_command(flow.flow, p.FLOW_ENABLE)
        for leg in range(2):
            await registers.add_key(leg, flow.rx_ip, flow.rx_port, flow.flow)
    return registers


@cocotb.test()
async def frame_in_first_cycle_after_reset(dut):
    """A frame whose first beat comes in the first cycle after reset is not ready, on both legs."""
    flow = make_flow(85, payload=300)
    env, registers, scoreboard = await start(dut, [flow])
    config = scoreboard.config
    frame = flow.frame(seq=3, timestamp=0)
    watch = ResetWatch(env)
    for leg in range(2):
        env.rx_source[leg].pause = True

    async def frames_and_read():
        for leg in range(2):
            await env.send_frame(leg, frame)
        await registers.read(p.REGISTER_BY_NAME["ID"].address)

    # The read is presented in reset, so its handshake marks the first cycle after it
    task = await reset_with_access(env, watch, access=frames_and_read)
    for leg in range(2):
        env.rx_source[leg].pause = False
    await task
    for leg in range(2):
        await env.rx_source[leg].wait()
    await env.wait_cycles(4)
    firsts = [item.first_cycle for item in env.rx if item.data == frame]
    assert firsts == [watch.handshakes.get("ar")] * 2, (firsts, watch.handshakes, env.reset_edge)

    # After configuration only the next frames pass
    forget_traffic(env)
    registers = await reconfigure_without_warm_up(env, config, [flow])
    await env.play([(env.cycle + 2, leg, flow.frame(seq=4, timestamp=10), False)
                    for leg in range(2)])
    await env.wait_cycles(8000)
    for leg in range(2):
        assert await registers.counter(Group.LEG, Rx.NOT_READY, leg) == 1, f"leg {leg}"
        assert await registers.counter(Group.LEG, Rx.FRAME, leg) == 1, f"leg {leg}"
    assert [rtp_seq(item.data) for item in env.tx] == [4]


@cocotb.test()
async def commands_refused_until_init_done(dut):
    """After a reset in mid-traffic, FLOW_CMD and LK_CMD are refused until INIT_DONE, which
    comes within 16,384 cycles."""
    flows = [make_flow(flow, delay=1_500) for flow in (86, 87)]
    env, registers, scoreboard = await start(dut, flows)
    watch = ResetWatch(env)
    traffic = cocotb.start_soon(env.play(spaced(paced(flows, 30, 30, env.cycle + 20))))
    await env.wait_cycles(400)
    await reset_with_access(env, watch)
    assert not watch.errors, watch.errors[:5]
    registers = Registers(env)
    env.table = FlowTable()

    # Before INIT_DONE, with frames still arriving
    assert not await registers.get("STATUS") & 1, "INIT_DONE set in the first cycles after reset"
    await registers.set("FLOW_SEL", 86)
    await registers.set("FLOW_CMD", p.FLOW_ENABLE)
    status = await registers.get("FLOW_STATUS")
    assert status & 8 and not status & 1, f"ENABLE before INIT_DONE: FLOW_STATUS {status:#x}"
    await registers.set("LK_KEY_IP", flows[0].rx_ip)
    await registers.set("LK_KEY_PORT", flows[0].rx_port)
    await registers.set("LK_ENTRY", 1 << 16 | 86 << 20)
    await registers.set("LK_CMD", p.LK_STAGE)
    staged = await registers.get("LK_STATUS") & 0xF
    assert staged == 0, f"LK_CMD STAGE before INIT_DONE staged {staged}"

    # INIT_DONE within 16,384 cycles of the end of reset
    done_cycle = None
    while env.cycle - env.reset_edge < 20_000:
        if await registers.get("STATUS") & 1:
            done_cycle = env.cycle
            break
        await env.wait_cycles(16)
    assert done_cycle is not None, "INIT_DONE never set"
    # The poll adds up to 32 cycles
    latency = done_cycle - env.reset_edge
    assert latency <= 16_384 + 32, f"INIT_DONE {latency} cycles after reset"

    # Afterwards the same commands act
    await registers.write_params(86, flows[0].params)
    status = await registers.flow_command(86, p.FLOW_ENABLE)
    assert status & 1
    key = lookup_key(0, flows[0].rx_ip, flows[0].rx_port)
    await registers.stage(env.table.plan_insert(key, 86)[0])
    assert await registers.get("LK_STATUS") & 0xF == 1
    await registers.set("LK_CMD", p.LK_CLEAR)
    await traffic
