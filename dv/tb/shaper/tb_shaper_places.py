# =============================================================================
# tb_shaper_places.py : two released packets per flow in the regulator buffer
# =============================================================================

from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from shaper_env import (CMD_DISABLE, CMD_ENABLE, DEPART, FLOW_PARAMS, FREE, GLOBAL_CFG, RELEASE,
                        pack, unpack)
from shaper_ref import to_rate

FLOW = 5
LENGTH = 114


class Bench:
    """Plays a playout that holds two credits per flow, and an egress whose
    ready the test sets."""

    def __init__(self, dut):
        self.dut = dut
        self.now = 1000
        self.cycle = 0
        self.credits = []
        self.departs = []
        self.frees = []
        self.disable_done = []
        self.release = None
        self.ready = 0
        self.free_ready = 1

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.now_i.value = self.now
        dut.cfg_i.value = pack(GLOBAL_CFG, port_rate=to_rate(Fraction(1, 8)), port_overhead=24)
        dut.param_valid_i.value = 0
        dut.param_flow_i.value = 0
        dut.param_i.value = 0
        dut.release_valid_i.value = 0
        dut.release_i.value = 0
        dut.depart_ready_i.value = 0
        dut.free_ready_i.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        while not int(dut.init_done_o.value):
            await self.step()

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if int(dut.credit_valid_o.value):
            self.credits.append(int(dut.credit_flow_o.value))
        if int(dut.depart_valid_o.value) and self.ready:
            self.departs.append(unpack(DEPART, int(dut.depart_o.value)))
        if int(dut.free_valid_o.value) and self.free_ready:
            self.frees.append(unpack(FREE, int(dut.free_o.value)))
        if int(dut.disable_done_valid_o.value):
            self.disable_done.append(int(dut.disable_done_flow_o.value))
        self.cycle += 1
        self.now += 2 if self.cycle % 12 else 3
        dut.now_i.value = self.now
        dut.param_valid_i.value = 0
        dut.release_valid_i.value = 0
        if self.release is not None:
            dut.release_valid_i.value = 1
            dut.release_i.value = self.release
            self.release = None
        dut.depart_ready_i.value = self.ready
        dut.free_ready_i.value = self.free_ready

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def holding(self):
        return (int(self.dut.holding_o.value) >> FLOW) & 1

    async def configure(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.param_valid_i.value = 1
        dut.param_flow_i.value = FLOW
        dut.param_i.value = pack(FLOW_PARAMS, rate_x=to_rate(Fraction(1, 100)),
                                 rate_t=to_rate(Fraction(1, 50)), tau=2000, nominal_len=128)
        await self.step()
        await self.run(12)

    async def command(self, cmd):
        self.release = pack(RELEASE, is_cmd=1, cmd=cmd, flow=FLOW)
        await self.run(16)

    async def send(self, seq):
        self.release = pack(RELEASE, flow=FLOW, ext_seq=seq, slot=200 + seq, length=LENGTH,
                            release_time=self.now)
        await self.step()


@cocotb.test()
async def two_packets_wait_behind_scheduled_one(dut):
    """Packets released while the flow's packet is scheduled enter in release order, one credit each."""
    bench = Bench(dut)
    await bench.start()
    await bench.configure()
    await bench.command(CMD_ENABLE)

    # The egress is not ready, so the first packet stays in the scheduler
    await bench.send(10)
    await bench.send(11)
    await bench.run(30)
    assert bench.credits == [FLOW], bench.credits
    await bench.send(12)
    await bench.run(30)
    assert bench.credits == [FLOW], "a packet entered beside the scheduled one"
    assert bench.holding() == 1

    bench.ready = 1
    await bench.run(120)
    assert [depart["ext_seq"] for depart in bench.departs] == [10, 11, 12]
    assert [depart["slot"] for depart in bench.departs] == [210, 211, 212]
    assert all(depart["length"] == LENGTH for depart in bench.departs)
    assert bench.credits == [FLOW] * 3, bench.credits
    assert bench.holding() == 0
    assert not bench.frees


@cocotb.test()
async def disable_frees_both_waiting_packets(dut):
    """A disable returns both waiting packets in release order; the scheduled one departs."""
    bench = Bench(dut)
    await bench.start()
    await bench.configure()
    await bench.command(CMD_ENABLE)

    await bench.send(20)
    await bench.send(21)
    await bench.run(30)
    await bench.send(22)
    await bench.run(30)

    # FREE backpressure while the disable takes effect
    bench.free_ready = 0
    await bench.command(CMD_DISABLE)
    assert bench.disable_done == [FLOW]
    assert bench.holding() == 1
    bench.free_ready = 1
    await bench.run(10)
    assert [(free["ext_seq"], free["slot"], free["advance"], free["word"]) for free in bench.frees] \
        == [(21, 221, 0, 0), (22, 222, 0, 0)], bench.frees

    bench.ready = 1
    await bench.run(60)
    assert [depart["ext_seq"] for depart in bench.departs] == [20]
    assert bench.credits == [FLOW], bench.credits
    assert bench.holding() == 0

    # Enabled again, the flow starts with empty places
    await bench.command(CMD_ENABLE)
    await bench.send(30)
    await bench.send(31)
    await bench.run(80)
    assert [depart["ext_seq"] for depart in bench.departs] == [20, 30, 31]
    assert len(bench.frees) == 2
