# =============================================================================
# playout_env.py : drivers, monitors and scoreboard for sps_playout
# =============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from playout_ref import PlayoutRef

CLOCK_PS = 2083
FRAC_BITS = 40

# Watchdogs on waits for the design, in cycles. Initialization must finish
# within 16,384 cycles of reset (doc/interface.rst, Section 15).
INIT_CYCLES = 16_384
READY_CYCLES = 4_096

# A packet stored this shortly before another packet of its flow leaves may
# not yet have reached the play pipeline, and is then skipped and discarded.
RACE_NS = 120

# Port layouts, most significant field first
WRITTEN = [("is_cmd", 1), ("cmd", 2), ("flow", 9), ("ext_seq", 32), ("slot", 14), ("length", 12),
           ("timestamp", 32), ("arrival", 64), ("start", 1), ("resync", 1), ("error", 1)]
RELEASE = [("is_cmd", 1), ("cmd", 2), ("flow", 9), ("ext_seq", 32), ("slot", 14), ("length", 12),
           ("release_time", 64)]
FREE = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("word", 1), ("mask", 64), ("advance", 1)]
COUNT = [("flow", 9), ("ts_jump", 1), ("skipped", 16), ("discarded", 1), ("flushed", 7)]
CONFIG = [("rx_enable", 1), ("buf_base", 48), ("port_rate", 46), ("port_overhead", 8),
          ("egress_latency", 16), ("resync_k", 4), ("stale_window", 32), ("leg_holdoff", 32),
          ("map_limit", 32)]
PARAMS = [("ring_base", 14), ("ring_log", 4), ("tick", 56), ("delay", 30), ("other", 383)]

CMD_ENABLE = 1
CMD_DISABLE = 2


def pack(layout, **values):
    word = 0
    for name, width in layout:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


class PlayoutEnv:
    """Drives WRITTEN and credits, plays the shaper and the merge, and checks
    every release, slot release and count against PlayoutRef."""

    def __init__(self, dut, seed=1, credit_delay=(8, 8), free_ready_rate=1.0, latency_ns=160):
        self.dut = dut
        self.rng = random.Random(seed)
        self.credit_delay = credit_delay
        self.free_ready_rate = free_ready_rate
        self.latency_ns = latency_ns
        self.ref = None
        self.now = 0
        self.cycle = 0
        self.held = set()
        self.manual = set()
        self.credits = deque()
        self.releases = []
        self.commands = []
        self.frees = []
        self.expected_frees = Counter()
        self.counts = Counter()
        self.latency = {}
        self.races = 0

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------

    async def start(self, map_limit=100_000_000, now=(1 << 48) - 30_000):
        dut = self.dut
        self.ref = PlayoutRef(map_limit)
        self._ps = now * 1000
        self.now = now

        # Reset is asserted before the first clock edge, because the state
        # starts random and the assertions are enabled outside reset
        dut.rst_ni.set(Immediate(0))
        dut.clk_i.set(Immediate(0))
        dut.cfg_i.value = pack(CONFIG, map_limit=map_limit)
        dut.now_i.value = self.now
        dut.param_valid_i.value = 0
        dut.written_valid_i.value = 0
        dut.credit_valid_i.value = 0
        dut.free_ready_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
            self._tick()
        dut.rst_ni.value = 1
        cocotb.start_soon(self._run())
        for _ in range(INIT_CYCLES):
            if dut.init_done_o.value:
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError(f"init_done_o not set within {INIT_CYCLES} cycles of reset")

    def _tick(self):
        self._ps += CLOCK_PS
        self.now = self._ps // 1000
        self.dut.now_i.value = self.now

    # -------------------------------------------------------------------------
    # Drivers
    # -------------------------------------------------------------------------

    async def params(self, flow, ring_base, ring_log, tick_raw, delay):
        dut = self.dut
        self.ref.params(flow, ring_base, ring_log, tick_raw, delay)
        dut.param_valid_i.value = 1
        dut.param_flow_i.value = flow
        dut.param_i.value = pack(PARAMS, ring_base=ring_base, ring_log=ring_log, tick=tick_raw, delay=delay)
        await RisingEdge(dut.clk_i)
        dut.param_valid_i.value = 0

    async def _written(self, **fields):
        dut = self.dut
        dut.written_i.value = pack(WRITTEN, **fields)
        dut.written_valid_i.value = 1
        for _ in range(READY_CYCLES):
            await ReadOnly()
            ready = bool(dut.written_ready_o.value)
            now = self.now
            await RisingEdge(dut.clk_i)
            if ready:
                break
        else:
            raise AssertionError(f"written_ready_o low for {READY_CYCLES} cycles")
        dut.written_valid_i.value = 0
        return now

    async def enable(self, flow):
        now = await self._written(is_cmd=1, cmd=CMD_ENABLE, flow=flow)
        self.ref.enable(flow, now)

    async def disable(self, flow):
        await self._written(is_cmd=1, cmd=CMD_DISABLE, flow=flow)
        for slot, mask in self.ref.disable(flow):
            self.expected_frees[(flow, 0, slot, 1, mask, 0)] += 1

    async def setup_flow(self, flow, ring_base, ring_log, tick_ns, delay):
        tick_raw = round(tick_ns * (1 << FRAC_BITS))
        await self.params(flow, ring_base, ring_log, tick_raw, delay)
        await self.enable(flow)

    async def packet(self, flow, seq, ts, arrival=None, length=100, start=False, resync=False, error=False):
        """One completed write; arrival defaults to now."""
        state = self.ref.flow(flow)
        slot = state.slot(seq)
        arrival = self.now if arrival is None else arrival
        now = await self._written(flow=flow, ext_seq=seq, slot=slot, length=length, timestamp=ts % (1 << 32),
                                  arrival=arrival, start=int(start), resync=int(resync), error=int(error))
        kind, value = self.ref.written(flow, seq, length, ts, arrival, start, resync, error, now)
        if kind == "free":
            self.expected_frees[(flow, seq, slot, 0, 0, int(value))] += 1
        return value

    async def wait_ns(self, ns):
        end = self.now + ns
        while self.now < end:
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, time):
        while self.now < time:
            await RisingEdge(self.dut.clk_i)

    def manual_credit(self, flow):
        """Credits of the flow come back only through give_credit."""
        self.manual.add(flow)

    def give_credit(self, flow):
        """Returns the credit now if the shaper holds it."""
        if not self.ref.flow(flow).credit and all(entry[1] != flow for entry in self.credits):
            self.credits.append((self.cycle, flow))

    def hold_credit(self, flow, hold=True):
        if hold:
            self.held.add(flow)
        else:
            self.held.discard(flow)

    # -------------------------------------------------------------------------
    # Monitors
    # -------------------------------------------------------------------------

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self._tick()
            self.cycle += 1
            self._drive_credit()
            dut.free_ready_i.value = int(self.rng.random() < self.free_ready_rate)
            await ReadOnly()
            if dut.release_valid_o.value:
                self._on_release(unpack(RELEASE, int(dut.release_o.value)))
            if dut.free_valid_o.value and dut.free_ready_i.value:
                self._on_free(unpack(FREE, int(dut.free_o.value)))
            if dut.cnt_valid_o.value:
                count = unpack(COUNT, int(dut.cnt_o.value))
                for name in ("ts_jump", "skipped", "discarded", "flushed"):
                    if count[name]:
                        self.counts[(count["flow"], name)] += count[name]
            self._check_owed(self.now)

    def _drive_credit(self):
        dut = self.dut
        dut.credit_valid_i.value = 0
        for entry in self.credits:
            due, flow = entry
            if due <= self.cycle and flow not in self.held:
                self.credits.remove(entry)
                dut.credit_valid_i.value = 1
                dut.credit_flow_i.value = flow
                self.ref.credit(flow, self.now)
                break

    def _on_release(self, event):
        flow = event["flow"]
        if event["is_cmd"]:
            self.commands.append((flow, event["cmd"], self.now))
            return
        state = self.ref.flow(flow)
        eligible = None
        first = self.ref.first_present(flow)
        while (first is not None and first.seq != event["ext_seq"]
               and event["release_time"] - first.written <= RACE_NS
               and (event["ext_seq"] - first.seq) % (1 << 32) < (1 << 31)):
            del state.present[first.seq]
            self.ref.count(flow, "discarded")
            self.expected_frees[(flow, first.seq, first.slot, 0, 0, 0)] += 1
            self.races += 1
            first = self.ref.first_present(flow)
        if first is not None:
            eligible = max(first.deadline, state.credit_time, first.written)
        item = self.ref.release(flow, event["ext_seq"], event["release_time"])
        assert event["slot"] == item.slot, f"flow {flow} seq {item.seq}: slot {event['slot']} expected {item.slot}"
        assert event["length"] == item.length, f"flow {flow} seq {item.seq}: length"
        cause = ("deadline" if eligible == item.deadline else
                 "credit" if eligible == state.credit_time else "written")
        delay = event["release_time"] - eligible
        self.latency[cause] = max(self.latency.get(cause, 0), delay)
        self.releases.append((flow, item.seq, event["release_time"], item.deadline))
        if flow not in self.manual:
            low, high = self.credit_delay
            self.credits.append((self.cycle + self.rng.randint(low, high), flow))

    def _on_free(self, event):
        key = (event["flow"], event["ext_seq"], event["slot"], event["word"], event["mask"], event["advance"])
        assert self.expected_frees[key] > 0, f"unexpected slot release {event}"
        self.expected_frees[key] -= 1
        if not self.expected_frees[key]:
            del self.expected_frees[key]
        self.frees.append(event)

    def _check_owed(self, now):
        for flow in self.ref.flows:
            item = self.ref.due(flow, now)
            if item is None:
                continue
            state = self.ref.flow(flow)
            eligible = max(item.deadline, state.credit_time, item.written)
            assert now - eligible <= self.latency_ns, (
                f"flow {flow}: {item.seq} due since {eligible} not released at {now}")

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------

    async def finish(self, settle_ns=2000):
        await self.wait_ns(settle_ns)
        assert not self.expected_frees, f"slot releases missing: {dict(self.expected_frees)}"
        expected = Counter({key: value for key, value in self.ref.counts.items() if value})
        assert self.counts == expected, f"counts {dict(self.counts)} expected {dict(expected)}"
        for flow in self.ref.flows:
            assert self.ref.due(flow, self.now) is None, f"flow {flow} still owes a packet"
        for cause, value in sorted(self.latency.items()):
            self.dut._log.info("longest release after the packet became due by %s: %d ns", cause, value)
