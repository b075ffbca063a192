# =============================================================================
# ptp_env.py : testbench environment of sps_ptp_top
# =============================================================================

import os
import pickle
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer
from cocotb_bus.bus import Bus
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus, AxiLiteBBus, AxiLiteRBus,
                                         AxiLiteReadBus, AxiLiteWBus, AxiLiteWriteBus)

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from sps_ptp_model import regs as r  # noqa: E402
from sps_ptp_model import frames  # noqa: E402

# =============================================================================
# Constants
# =============================================================================

PERIOD_PS = 2083
PORTS = 4
EXT_INPUTS = 2
BEAT_BYTES = 64

# Positions in the monitor words of the harness
STREAM_RX_VALID = 0
STREAM_TX_IN_VALID = 4
STREAM_TX_IN_READY = 8
STREAM_TX_OUT_VALID = 12
STREAM_TX_OUT_READY = 16

# Each channel has its valid and ready bits side by side, valid first
AXIL_AW = 0
AXIL_W = 2
AXIL_B = 4
AXIL_AR = 6
AXIL_R = 8

MISC_PPS = 0
MISC_PEROUT = 1
MISC_STEP = 2
MISC_IRQ = 3
MISC_EXT = 4
MISC_RESET = 6


# =============================================================================
# Bus construction with suffixed port names
# =============================================================================

def mapped_bus(bus_class, dut, prefix):
    """Bus whose signals are prefix_name_i or prefix_name_o, whichever exists."""
    def port(name):
        for suffix in ("_i", "_o"):
            if hasattr(dut, f"{prefix}_{name}{suffix}"):
                return f"{prefix}_{name}{suffix}"
        return None

    signals = {name: port(name) for name in bus_class._signals}
    optional = {name: port(name) for name in bus_class._optional_signals if port(name)}
    bus = Bus.__new__(bus_class)
    Bus.__init__(bus, dut, None, signals, optional_signals=optional)
    return bus


def axil_bus(dut):
    write = AxiLiteWriteBus(mapped_bus(AxiLiteAWBus, dut, "s_axil"),
                            mapped_bus(AxiLiteWBus, dut, "s_axil"),
                            mapped_bus(AxiLiteBBus, dut, "s_axil"))
    read = AxiLiteReadBus(mapped_bus(AxiLiteARBus, dut, "s_axil"),
                          mapped_bus(AxiLiteRBus, dut, "s_axil"))
    return AxiLiteBus(write, read)


# =============================================================================
# Ready patterns
# =============================================================================

def stall_pattern(probability, seed, burst=1):
    generator = random.Random(seed)
    while True:
        stalled = generator.random() < probability
        for _ in range(burst):
            yield stalled


def window_pattern(start, length):
    """Ready low for length cycles after start cycles, then high."""
    for _ in range(start):
        yield False
    for _ in range(length):
        yield True
    while True:
        yield False


# =============================================================================
# Trace of the ports
# =============================================================================

@dataclass
class Beat:
    data: bytes
    keep: int
    last: int
    user: int


@dataclass
class Trace:
    """Everything seen at the ports, by cycle, for the model to replay."""

    ports: int = PORTS
    cycles: int = 0
    reset: bytearray = field(default_factory=bytearray)
    stream: list = field(default_factory=list)
    axil: list = field(default_factory=list)
    misc: bytearray = field(default_factory=bytearray)
    sys_time: list = field(default_factory=list)
    ptp_time: list = field(default_factory=list)
    rx: dict = field(default_factory=dict)
    tx_in: dict = field(default_factory=dict)
    tx_out: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    reads: dict = field(default_factory=dict)
    read_data: list = field(default_factory=list)
    write_resps: list = field(default_factory=list)
    violations: list = field(default_factory=list)

    def bit(self, cycle, position):
        return self.stream[cycle] >> position & 1


def beat_value(signal_data, signal_keep, signal_last, signal_user):
    keep = int(signal_keep.value)
    data = int(signal_data.value).to_bytes(BEAT_BYTES, "little")
    return Beat(data, keep, int(signal_last.value), int(signal_user.value))


def beat_bytes(beat):
    return beat.data[:bin(beat.keep).count("1")]


# =============================================================================
# Environment
# =============================================================================

class PtpEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.cycle = -1
        self.trace = Trace()
        self.reset_cycles = []
        self.ready_patterns = [None] * PORTS
        self.ext_level = 0
        self.aw_pending = []
        self.w_pending = []
        self.ar_pending = []
        self.handles = {}
        self.edge = Event()

    # =========================================================================
    # Start and reset
    # =========================================================================

    async def start(self, reset_cycles=8, idle_inputs=True):
        dut = self.dut
        dut.rst_ni.set(Immediate(1))
        dut.ext_event_i.set(Immediate(0))
        for port in range(PORTS):
            for prefix in (f"rx{port}_axis", f"tx{port}_in_axis"):
                for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid"):
                    getattr(dut, f"{prefix}_{name}_i").set(Immediate(0))
            getattr(dut, f"tx{port}_out_axis_tready_i").set(Immediate(0))
        # A falling edge of rst_ni before the first clock edge resets the
        # flops that start from a random state
        await Timer(500, unit="ps")
        dut.rst_ni.value = 0
        await Timer(500, unit="ps")
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps", period_high=PERIOD_PS // 2).start())

        self.rx_source = [AxiStreamSource(mapped_bus(AxiStreamBus, dut, f"rx{port}_axis"), dut.clk_i)
                          for port in range(PORTS)]
        self.tx_source = [AxiStreamSource(mapped_bus(AxiStreamBus, dut, f"tx{port}_in_axis"), dut.clk_i)
                          for port in range(PORTS)]
        self.tx_sink = [AxiStreamSink(mapped_bus(AxiStreamBus, dut, f"tx{port}_out_axis"), dut.clk_i)
                        for port in range(PORTS)]
        self.axil = AxiLiteMaster(axil_bus(dut), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.registers = Registers(self)
        for source in self.rx_source + self.tx_source:
            source.log.setLevel("WARNING")
        for sink in self.tx_sink:
            sink.log.setLevel("WARNING")
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")

        self.handles = {
            "stream": dut.mon_stream_o, "axil": dut.mon_axil_o, "misc": dut.mon_misc_o,
            "sys": dut.sys_time_o, "ptp": dut.ptp_time_o,
        }
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._ready())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8):
        """Hold rst_ni low for cycles cycles; return in the first cycle after reset."""
        dut = self.dut
        start = self.cycle + 1
        await self.wait_cycle(start)
        dut.rst_ni.value = 0
        await self.wait_cycle(start + cycles)
        dut.rst_ni.value = 1
        # Released at the third edge that samples rst_ni high
        first = start + cycles + r.RESET_RELEASE_EDGES
        await self.wait_cycle(first)
        self.reset_cycles.append(first - 1)

    def first_cycle_after_reset(self):
        return self.reset_cycles[-1] + 1

    # =========================================================================
    # Monitor
    # =========================================================================

    async def _monitor(self):
        dut = self.dut
        trace = self.trace
        handles = self.handles
        rx_signals = [(getattr(dut, f"rx{p}_axis_tdata_i"), getattr(dut, f"rx{p}_axis_tkeep_i"),
                       getattr(dut, f"rx{p}_axis_tlast_i"), getattr(dut, f"rx{p}_axis_tuser_i"))
                      for p in range(PORTS)]
        tx_in_signals = [(getattr(dut, f"tx{p}_in_axis_tdata_i"), getattr(dut, f"tx{p}_in_axis_tkeep_i"),
                          getattr(dut, f"tx{p}_in_axis_tlast_i"), getattr(dut, f"tx{p}_in_axis_tuser_i"))
                         for p in range(PORTS)]
        tx_out_signals = [(getattr(dut, f"tx{p}_out_axis_tdata_o"), getattr(dut, f"tx{p}_out_axis_tkeep_o"),
                           getattr(dut, f"tx{p}_out_axis_tlast_o"), getattr(dut, f"tx{p}_out_axis_tuser_o"))
                          for p in range(PORTS)]
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            edge, self.edge = self.edge, Event()
            edge.set()
            await ReadOnly()
            cycle = self.cycle
            stream = int(handles["stream"].value)
            axil = int(handles["axil"].value)
            misc = int(handles["misc"].value)
            trace.stream.append(stream)
            trace.axil.append(axil)
            trace.misc.append(misc)
            trace.reset.append(0 if misc >> MISC_RESET & 1 else 1)
            trace.sys_time.append(int(handles["sys"].value))
            trace.ptp_time.append(int(handles["ptp"].value))
            trace.cycles = cycle + 1

            # Streams
            if stream:
                for port in range(PORTS):
                    if stream >> (STREAM_RX_VALID + port) & 1:
                        trace.rx.setdefault(cycle, {})[port] = beat_value(*rx_signals[port])
                    if stream >> (STREAM_TX_IN_VALID + port) & 1:
                        trace.tx_in.setdefault(cycle, {})[port] = beat_value(*tx_in_signals[port])
                    if stream >> (STREAM_TX_OUT_VALID + port) & 1:
                        trace.tx_out.setdefault(cycle, {})[port] = beat_value(*tx_out_signals[port])

            # Register accesses
            if axil:
                self._axil(cycle, axil)

    def _axil(self, cycle, axil):
        dut = self.dut
        trace = self.trace

        def fired(position):
            return axil >> position & 3 == 3

        if fired(AXIL_AW):
            self.aw_pending.append(int(dut.s_axil_awaddr_i.value))
        if fired(AXIL_W):
            self.w_pending.append((int(dut.s_axil_wdata_i.value), int(dut.s_axil_wstrb_i.value)))
        while self.aw_pending and self.w_pending:
            address = self.aw_pending.pop(0)
            data, strobes = self.w_pending.pop(0)
            trace.writes.setdefault(cycle, []).append((address, data, strobes))
        if fired(AXIL_B):
            trace.write_resps.append((cycle, int(dut.s_axil_bresp_o.value)))
        if fired(AXIL_AR):
            address = int(dut.s_axil_araddr_i.value)
            trace.reads.setdefault(cycle, []).append(address)
            self.ar_pending.append((cycle, address))
        if fired(AXIL_R):
            if not self.ar_pending:
                trace.violations.append(f"cycle {cycle}: read data without a read address")
            else:
                issued, address = self.ar_pending.pop(0)
                trace.read_data.append((issued, address, cycle, int(dut.s_axil_rdata_o.value),
                                        int(dut.s_axil_rresp_o.value)))

    # =========================================================================
    # Transmit ready
    # =========================================================================

    def set_ready(self, port, pattern):
        """pattern yields True for a stalled cycle; None keeps ready high."""
        self.ready_patterns[port] = pattern

    async def _ready(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            for port in range(PORTS):
                pattern = self.ready_patterns[port]
                stalled = next(pattern, False) if pattern is not None else False
                self.tx_sink[port].pause = stalled

    # =========================================================================
    # Stimulus
    # =========================================================================

    async def send_rx(self, port, frame, mac_error=False):
        await self.rx_source[port].send(AxiStreamFrame(frame, tuser=int(mac_error)))

    async def send_tx(self, port, frame, error=False):
        await self.tx_source[port].send(AxiStreamFrame(frame, tuser=int(error)))

    async def wait_cycle(self, cycle):
        """Return in the time step of the rising edge that starts cycle, after the monitor."""
        while self.cycle < cycle:
            await self.edge.wait()

    async def inject(self, frames):
        """Start frames at exact cycles: frames are (cycle, kind, port, data, error)
        with kind "rx" or "tx". A source must have sent its earlier frames by then."""
        items = sorted(frames, key=lambda item: item[0])
        for cycle, kind, port, data, error in items:
            # A frame queued in cycle c - 1 is driven from the edge that starts c
            await self.wait_cycle(cycle - 1)
            source = (self.rx_source if kind == "rx" else self.tx_source)[port]
            if not source.empty():
                raise AssertionError(f"cycle {cycle}: {kind} source {port} busy for an injected frame")
            source.send_nowait(AxiStreamFrame(data, tuser=int(error)))

    async def warm_up(self):
        """One frame on every tap and transmit input ends what reset left open."""
        for port in range(PORTS):
            await self.send_rx(port, frames.filler(64, port))
            await self.send_tx(port, frames.filler(64, port))
        await self.wait_sources()
        await self.wait_tx_drained()

    async def wait_sources(self):
        for source in self.rx_source + self.tx_source:
            await source.wait()

    async def wait_tx_drained(self, limit=10_000):
        for _ in range(limit):
            if all(source.idle() for source in self.tx_source) and self.tx_quiet(3):
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError("transmit paths never drained")

    def tx_quiet(self, cycles):
        stream = self.trace.stream
        if len(stream) < cycles:
            return False
        mask = 0xF << STREAM_TX_OUT_VALID | 0xF << STREAM_TX_IN_VALID
        return all(not value & mask for value in stream[-cycles:])

    async def ext_pulse(self, index, cycle, width=4):
        """Raise ext_event_i[index] in cycle (driven after the edge that starts it)."""
        await self.wait_cycle(cycle)
        self.ext_level |= 1 << index
        self.dut.ext_event_i.value = self.ext_level
        await self.wait_cycle(cycle + width)
        self.ext_level &= ~(1 << index)
        self.dut.ext_event_i.value = self.ext_level

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # =========================================================================
    # Outputs
    # =========================================================================

    def tx_frames(self, port):
        """Frames transferred at a transmit output, with their first and last cycles."""
        frames = []
        current = None
        previous = 0
        resets = self.trace.reset
        for cycle in sorted(self.trace.tx_out):
            beat = self.trace.tx_out[cycle].get(port)
            if beat is None or not self.trace.bit(cycle, STREAM_TX_OUT_READY + port):
                continue
            # A frame cut by a reset is not joined to the beats after it
            if current is not None and any(resets[previous:cycle]):
                current = None
            previous = cycle
            if current is None:
                current = OutFrame(port, b"", cycle, cycle, 0)
            current.data += beat_bytes(beat)
            if beat.last:
                current.last_cycle = cycle
                current.user = beat.user
                frames.append(current)
                current = None
        return frames


    def tx_in_cycles(self, port):
        """Cycles in which a transmit input beat was taken."""
        trace = self.trace
        return [cycle for cycle in sorted(trace.tx_in) if port in trace.tx_in[cycle]
                and trace.bit(cycle, STREAM_TX_IN_READY + port)]


@dataclass
class OutFrame:
    port: int
    data: bytes
    first_cycle: int
    last_cycle: int
    user: int


# =============================================================================
# Register access
# =============================================================================

class Registers:
    def __init__(self, env):
        self.env = env
        self.master = env.axil

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def get(self, address):
        value, resp = await self.read(address)
        assert resp == 0, f"read of {address:#06x} answered {resp}"
        return value

    async def set(self, address, value):
        resp = await self.write(address, value)
        assert resp == 0, f"write of {address:#06x} answered {resp}"

    # =========================================================================
    # Configuration
    # =========================================================================

    async def port_ctrl(self, port, value):
        await self.set(r.port_register(port, r.PORT_CTRL), value)

    async def port_corrections(self, port, rx, tx):
        await self.set(r.port_register(port, r.PORT_RX_CORR_LO), rx & 0xFFFFFFFF)
        await self.set(r.port_register(port, r.PORT_RX_CORR_HI), rx >> 32 & 0xFF)
        await self.set(r.port_register(port, r.PORT_TX_CORR_LO), tx & 0xFFFFFFFF)
        await self.set(r.port_register(port, r.PORT_TX_CORR_HI), tx >> 32 & 0xFF)

    async def ext_corrections(self, corrections):
        for index, value in enumerate(corrections):
            await self.set(r.EXT_CORR_LO[index], value & 0xFFFFFFFF)
            await self.set(r.EXT_CORR_HI[index], value >> 32 & 0xFF)

    # =========================================================================
    # Clock commands
    # =========================================================================

    async def clock_value(self, sec, ns, frac=0):
        await self.set(r.CLOCK_SEC_HI, sec >> 32 & 0xFFFF)
        await self.set(r.CLOCK_SEC_LO, sec & 0xFFFFFFFF)
        await self.set(r.CLOCK_NS, ns)
        await self.set(r.CLOCK_FRAC, frac)

    async def clock_set(self, sec, ns, frac=0):
        await self.clock_value(sec, ns, frac)
        await self.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_SET))

    async def clock_step(self, sec, ns, frac=0):
        """Step by sec (signed) plus ns in [0, 10^9) plus frac."""
        await self.clock_value(sec & ((1 << 48) - 1), ns, frac)
        await self.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_STEP))

    async def clock_freq(self, word):
        await self.set(r.FREQ, word & 0xFFFFFFFF)
        await self.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_FREQ))

    async def snapshot(self):
        await self.set(r.CLOCK_CMD, r.clock_cmd_word(r.CMD_SNAPSHOT))
        values = {}
        for name, address in r.SNAPSHOT_REGISTERS.items():
            values[name] = await self.get(address)
        return values

    # =========================================================================
    # Records and counters
    # =========================================================================

    async def read_record(self):
        words = [await self.get(r.RECORD_WORD0)]
        if not words[0] >> 31 & 1:
            return words
        for index in range(1, r.RECORD_WORDS):
            words.append(await self.get(r.RECORD_WORD0 + 4 * index))
        return words

    async def drain_records(self, limit=r.RECORD_QUEUE_DEPTH + 64):
        records = []
        for _ in range(limit):
            words = await self.read_record()
            if not words[0] >> 31 & 1:
                break
            records.append(words)
        return records

    async def port_counters(self, port):
        return [await self.get(r.port_counter(port, index)) for index in range(r.PORT_COUNTERS)]

    async def core_counters(self):
        return [await self.get(r.core_counter(index)) for index in range(r.CORE_COUNTERS)]


# =============================================================================
# Bring-up and finish
# =============================================================================

FULL_CTRL = r.RX_ENABLE | r.TX_ENABLE | r.ETHERNET | r.UDP_IPV4
LATENCY_LIMIT = 1 << 39


def run_seed(offset=0):
    """Seed of a test: the run's SEED (1 unless given) combined with the test's own."""
    import sim_options
    return sim_options.seed() * 1000 + offset


def random_correction(generator, limit=LATENCY_LIMIT):
    return generator.randrange(-limit + 1, limit) & ((1 << 40) - 1)


async def bring_up(dut, seed, ctrl=FULL_CTRL, corrections=True, warm_up=True):
    """Reset, configure every port and end the frames that reset leaves open."""
    env = PtpEnv(dut, seed)
    await env.start()
    registers = env.registers
    env.corrections = {}
    for port in range(PORTS):
        await registers.port_ctrl(port, ctrl if isinstance(ctrl, int) else ctrl[port])
        if corrections:
            rx = random_correction(env.random)
            tx = random_correction(env.random)
            await registers.port_corrections(port, rx, tx)
            env.corrections[port] = (rx, tx)
    if warm_up:
        await env.warm_up()
    return env


async def finish(env, drain=True, counters=True, power_up=False):
    """Let the streams drain, read out the records and counters, and replay the trace."""
    from ptp_scoreboard import Scoreboard
    await env.wait_sources()
    await env.wait_tx_drained()
    await env.cycles(64)
    registers = env.registers
    if drain:
        env.records = await registers.drain_records()
    if counters:
        env.port_counts = [await registers.port_counters(port) for port in range(PORTS)]
        env.core_counts = await registers.core_counters()
        env.irq_status = await registers.get(r.IRQ_STATUS)
    await env.cycles(2 * 16 + 8)
    dump = os.environ.get("SPS_TRACE_DUMP")
    if dump:
        with open(dump, "wb") as handle:
            pickle.dump(env.trace, handle)
    scoreboard = Scoreboard(env, env.dut._log)
    scoreboard.check_power_up = power_up
    errors = scoreboard.run()
    env.dut._log.warning(f"cycle {env.cycle}: {len(getattr(env, 'records', []))} records read, {scoreboard.summary()}")
    env.scoreboard = scoreboard
    assert not errors, f"{len(errors)} scoreboard errors, first: {errors[0]}"
    return scoreboard
