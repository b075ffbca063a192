# =============================================================================
# tb_pqueue.py : sps_pqueue against its cycle model
# =============================================================================

import os
import random

import cocotb
from cocotb.handle import Immediate
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from pqueue_ref import POP_LATENCY, UPDATE_LATENCY, PqueueRef

KEY_W = int(os.environ.get("PQUEUE_KEY_W", "48"))
LEAVES = int(os.environ.get("PQUEUE_LEAVES", "512"))
KEY_MASK = (1 << KEY_W) - 1


class PqueueEnv:
    """Drives updates and pops and compares the minimum in every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ref = PqueueRef(KEY_W)
        self.cycle = 0
        self.pops = []
        self.updates = 0
        self.shown_valid = 0
        self.next_shown = None
        self.next_checked = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        dut.upd_valid_i.value = 0
        dut.upd_id_i.value = 0
        dut.upd_set_i.value = 0
        dut.upd_class_i.value = 0
        dut.upd_key_i.value = 0
        dut.pop_i.value = 0
        # Reset and clock are written before the first evaluation, so no
        # property sees the random state of the flops
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        for _ in range(LEAVES // 8 + 4):
            await FallingEdge(dut.clk_i)
            assert int(dut.min_valid_o.value) == 0
        assert int(dut.init_done_o.value) == 1
        assert int(dut.upd_ready_o.value) == 1

    def outputs(self):
        dut = self.dut
        valid = int(dut.min_valid_o.value)
        if not valid:
            return (False, None, None, None)
        return (True, int(dut.min_id_o.value), int(dut.min_class_o.value),
                int(dut.min_key_o.value))

    def next_outputs(self):
        """Minimum announced for the next cycle, after this cycle's pop."""
        dut = self.dut
        valid = int(dut.next_valid_o.value)
        if not valid:
            return (False, None, None, None)
        return (True, int(dut.next_id_o.value), int(dut.next_class_o.value),
                int(dut.next_key_o.value))

    async def run(self, cycles, stimulus):
        """Each cycle: check the minimum, then let stimulus pick the inputs."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.ref.advance(self.cycle)
            got = self.outputs()
            want = self.ref.expected(self.cycle)
            assert got == want, f"cycle {self.cycle}: shown {got}, model {want}"
            if self.next_shown is not None:
                assert got == self.next_shown, \
                    f"cycle {self.cycle}: shown {got}, announced {self.next_shown}"
                self.next_checked += got[0]
            self.shown_valid += got[0]

            update, pop = stimulus(self, got)
            if update is not None:
                leaf, set_, cls, key = update
                dut.upd_valid_i.value = 1
                dut.upd_id_i.value = leaf
                dut.upd_set_i.value = set_
                dut.upd_class_i.value = cls
                dut.upd_key_i.value = key & KEY_MASK
                self.ref.update(self.cycle, leaf, set_, cls, key & KEY_MASK)
                self.updates += 1
            else:
                dut.upd_valid_i.value = 0
            if pop and got[0]:
                dut.pop_i.value = 1
                self.ref.pop(self.cycle, got[1])
                self.pops.append((self.cycle, got[1]))
            else:
                dut.pop_i.value = 0
            # The next minimum depends on this cycle's pop
            await ReadOnly()
            self.next_shown = self.next_outputs()
            self.cycle += 1

    async def drain(self):
        await self.run(UPDATE_LATENCY + POP_LATENCY + 2, lambda env, got: (None, False))


def random_stimulus(update_rate, pop_rate, set_rate, window, drift=1, hot=None, base=0):
    """Random updates around a slowly moving base key, pops of the shown leaf."""
    state = {"base": base}

    def stimulus(env, got):
        rng = env.rng
        state["base"] = (state["base"] + drift) & KEY_MASK
        update = None
        if rng.random() < update_rate:
            if hot is not None and got[0] and rng.random() < hot:
                leaf = got[1]
            else:
                leaf = rng.randrange(LEAVES)
            set_ = int(rng.random() < set_rate)
            cls = rng.randrange(2)
            key = state["base"] + rng.randrange(window)
            update = (leaf, set_, cls, key)
        return update, rng.random() < pop_rate

    return stimulus


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def random_traffic(dut):
    """Random updates and pops with a wide key spread."""
    env = PqueueEnv(dut, seed=1)
    await env.start()
    await env.run(6000, random_stimulus(0.7, 0.5, 0.8, 1 << 20, drift=64))
    await env.drain()
    assert len(env.pops) > 600
    assert env.next_checked > 1000, "few minimums checked against the next-cycle outputs"


@cocotb.test()
async def full_rate(dut):
    """An update in every cycle and a pop whenever the minimum shows."""
    env = PqueueEnv(dut, seed=2)
    await env.start()
    await env.run(4000, random_stimulus(1.0, 1.0, 0.9, 1 << 12, drift=3))
    await env.drain()
    spacing = [b[0] - a[0] for a, b in zip(env.pops, env.pops[1:])]
    assert min(spacing) == POP_LATENCY
    assert spacing.count(POP_LATENCY) > 0.9 * len(spacing), "pops fell behind one per four cycles"


@cocotb.test()
async def equal_keys(dut):
    """Few distinct keys, so ties resolve by class and then by leaf."""
    env = PqueueEnv(dut, seed=3)
    await env.start()
    await env.run(5000, random_stimulus(0.8, 0.4, 0.85, 4, drift=0))
    await env.drain()


@cocotb.test()
async def shown_leaf_updates(dut):
    """Updates aimed at the shown leaf race its pops."""
    env = PqueueEnv(dut, seed=4)
    await env.start()
    await env.run(5000, random_stimulus(0.9, 0.6, 0.7, 256, drift=1, hot=0.5))
    await env.drain()


@cocotb.test()
async def serial_wrap(dut):
    """Keys run across the wrap of the key width."""
    env = PqueueEnv(dut, seed=5)
    await env.start()
    # The live spread stays far below half the key range
    drift = KEY_MASK // 30000
    stimulus = random_stimulus(0.7, 0.5, 0.9, 1 << 10, drift=drift, base=KEY_MASK - 3000 * drift)
    await env.run(6000, stimulus)
    await env.drain()


@cocotb.test()
async def fill_and_empty(dut):
    """Every leaf set, then popped one by one to empty."""
    env = PqueueEnv(dut, seed=6)
    await env.start()
    order = list(range(LEAVES))
    env.rng.shuffle(order)

    def fill(env, got):
        if order:
            leaf = order.pop()
            return (leaf, 1, leaf % 2, env.rng.randrange(1 << 16)), False
        return None, False

    await env.run(LEAVES + UPDATE_LATENCY + 2, fill)
    await env.run(POP_LATENCY * LEAVES + 40, lambda env, got: (None, True))
    await env.drain()
    assert len(env.pops) == LEAVES
    assert [leaf for _, leaf in env.pops].count(env.pops[0][1]) == 1
