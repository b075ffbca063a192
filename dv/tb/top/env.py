# =============================================================================
# env.py : top-level testbench environment of sps_top
# =============================================================================

import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotb_bus.bus import Bus
from cocotbext.axi import (AxiBus, AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)
from cocotbext.axi.axi_channels import (AxiARBus, AxiAWBus, AxiBBus, AxiRBus, AxiReadBus,
                                        AxiWBus, AxiWriteBus)
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus, AxiLiteBBus, AxiLiteRBus,
                                         AxiLiteReadBus, AxiLiteWBus, AxiLiteWriteBus)
from cocotbext.axi.axil_master import AxiLiteWriteRespCmd
from cocotbext.axi.constants import AxiProt, AxiResp
from cocotbext.axi.memory import Memory

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from sps_model import params as p  # noqa: E402
from sps_model.lookup import FlowTable  # noqa: E402

from monitor import MemoryMonitor  # noqa: E402

# =============================================================================
# Constants
# =============================================================================

PERIOD_PS = 2083
SYS_NUM = 25 * 65536          # 48.16 ns per cycle times 12
SYS_DEN = 12
READ_LATENCY_NS = 500
CYCLES_PER_US = 480


WARM_UP_FRAME = bytes.fromhex("01005e000001020000000001080045000020000000004011"
                              "0000c0a80001efff0001") + bytes(26)


def ns_to_cycles(ns):
    return -(-ns * 12 // 25)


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


def axi_bus(dut):
    write = AxiWriteBus(mapped_bus(AxiAWBus, dut, "m_axi"), mapped_bus(AxiWBus, dut, "m_axi"),
                        mapped_bus(AxiBBus, dut, "m_axi"))
    read = AxiReadBus(mapped_bus(AxiARBus, dut, "m_axi"), mapped_bus(AxiRBus, dut, "m_axi"))
    return AxiBus(write, read)


def axil_bus(dut):
    write = AxiLiteWriteBus(mapped_bus(AxiLiteAWBus, dut, "s_axil"),
                            mapped_bus(AxiLiteWBus, dut, "s_axil"),
                            mapped_bus(AxiLiteBBus, dut, "s_axil"))
    read = AxiLiteReadBus(mapped_bus(AxiLiteARBus, dut, "s_axil"), mapped_bus(AxiLiteRBus, dut, "s_axil"))
    return AxiLiteBus(write, read)


def stream_bus(dut, prefix):
    return mapped_bus(AxiStreamBus, dut, prefix)


# =============================================================================
# Packet memory
# =============================================================================

class MemoryFaults:
    """Write and read response choices of the packet memory."""

    def __init__(self):
        self.write_error = None     # callable(address, index) -> resp or None
        self.read_error = None

    def write_resp(self, address, index):
        resp = self.write_error(address, index) if self.write_error else None
        return AxiResp.OKAY if resp is None else resp

    def read_resp(self, address, index):
        resp = self.read_error(address, index) if self.read_error else None
        return AxiResp.OKAY if resp is None else resp


class PipelinedWrite(AxiRamWrite):
    """Write side that answers each burst after a set number of cycles."""

    def __init__(self, *args, env=None, **kwargs):
        self.env = env
        self.responses = deque()
        self._b_cr = None
        super().__init__(*args, **kwargs)

    def _handle_reset(self, state):
        if state and self._b_cr is not None:
            self._b_cr.cancel()
            self._b_cr = None
            self.responses.clear()
        super()._handle_reset(state)

    async def _process_write(self):
        if self._b_cr is None:
            self._b_cr = cocotb.start_soon(self._send_responses())
        index = 0
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            length = int(aw.awlen) + 1
            for beat in range(length):
                w = await self.w_channel.recv()
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                strobes = int(w.wstrb)
                start = address + beat * self.byte_lanes
                for lane in range(self.byte_lanes):
                    if strobes >> lane & 1:
                        self.write((start + lane) % self.size, data[lane:lane + 1])
            resp = self.env.faults.write_resp(address, index)
            index += 1
            self.responses.append((self.env.cycle + self.env.write_latency, resp))

    async def _send_responses(self):
        while True:
            if self.responses and self.responses[0][0] <= self.env.cycle:
                _, resp = self.responses.popleft()
                b = self.b_channel._transaction_obj()
                b.bid = 0
                b.bresp = resp
                await self.b_channel.send(b)
            else:
                await RisingEdge(self.clock)


class PipelinedRead(AxiRamRead):
    """Read side with a fixed latency and any number of bursts outstanding."""

    def __init__(self, *args, env=None, **kwargs):
        self.env = env
        self.requests = deque()
        self._r_cr = None
        super().__init__(*args, **kwargs)

    def _handle_reset(self, state):
        if state and self._r_cr is not None:
            self._r_cr.cancel()
            self._r_cr = None
            self.requests.clear()
        super()._handle_reset(state)

    async def _process_read(self):
        if self._r_cr is None:
            self._r_cr = cocotb.start_soon(self._send_data())
        while True:
            ar = await self.ar_channel.recv()
            self.requests.append((self.env.cycle + self.env.read_latency, int(ar.araddr), int(ar.arlen) + 1))

    async def _send_data(self):
        index = 0
        while True:
            if self.requests and self.requests[0][0] <= self.env.cycle:
                _, address, length = self.requests.popleft()
                resp = self.env.faults.read_resp(address, index)
                index += 1
                for beat in range(length):
                    r = self.r_channel._transaction_obj()
                    r.rid = 0
                    r.rlast = beat == length - 1
                    r.rresp = resp
                    start = (address + beat * self.byte_lanes) % self.size
                    r.rdata = int.from_bytes(self.read(start, self.byte_lanes), "little")
                    await self.r_channel.send(r)
            else:
                await RisingEdge(self.clock)


class PacketMemory(Memory):
    def __init__(self, env, bus, clock, reset, size=1 << 26):
        super().__init__(size)
        self.write_if = PipelinedWrite(bus.write, clock, reset, reset_active_level=False,
                                       mem=self.mem, size=size, env=env)
        self.read_if = PipelinedRead(bus.read, clock, reset, reset_active_level=False,
                                     mem=self.mem, size=size, env=env)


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
# Observed transfers
# =============================================================================

@dataclass
class Burst:
    cycle: int
    address: int
    beats: int
    data: bytes = b""
    strobes: list = field(default_factory=list)
    resp: int = None
    done_cycle: int = None


@dataclass
class TxFrame:
    data: bytes
    first_cycle: int
    last_cycle: int
    now: int = 0


@dataclass
class RxFrame:
    leg: int
    data: bytes
    first_cycle: int
    last_cycle: int
    mac_error: bool
    arrival: int = 0


class Env:
    def __init__(self, dut, seed=1, sys_start_ns=1_000_000_000):
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.sys_start = sys_start_ns << 16
        self.cycle = 0
        self.reset_edge = None
        self.write_latency = ns_to_cycles(100)
        self.read_latency = ns_to_cycles(READ_LATENCY_NS)
        self.faults = MemoryFaults()
        self.table = FlowTable()
        self.memory_monitor = MemoryMonitor()

        self.aw = []
        self.ar = []
        self.rx = []
        self.tx = []
        self.irq_cycles = []
        self.violations = []
        self.rx_busy = [0, 0]

        self.mac_rate = None
        self.mac_overhead = 24
        self.tx_stall = None

    # =========================================================================
    # Time and reset
    # =========================================================================

    def sys_time(self, cycle):
        return self.sys_start + cycle * SYS_NUM // SYS_DEN

    def sys_time_port(self, cycle):
        """sys_time_i, which wraps at 64 bits while now keeps counting."""
        return self.sys_time(cycle) & ((1 << 64) - 1)

    def now(self, cycle):
        """now in a cycle: sys_time of the previous cycle, whole ns."""
        if self.reset_edge is None or cycle <= self.reset_edge + 1:
            return 0
        return self.sys_time(cycle - 1) >> 16

    def time_of_ns(self, ns):
        """First cycle whose now is at least ns."""
        cycle = ((ns << 16) - self.sys_start) * SYS_DEN // SYS_NUM
        while self.now(cycle) < ns:
            cycle += 1
        while cycle > 0 and self.now(cycle - 1) >= ns:
            cycle -= 1
        return cycle

    async def _clock_and_time(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            self.dut.sys_time_i.value = self.sys_time_port(self.cycle)

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.sys_time_i.value = self.sys_time_port(0)
        for leg in range(2):
            getattr(dut, f"rx{leg}_axis_tvalid_i").value = 0
            getattr(dut, f"rx{leg}_axis_tlast_i").value = 0
            getattr(dut, f"rx{leg}_axis_tuser_i").value = 0
            getattr(dut, f"rx{leg}_axis_tkeep_i").value = 0
            getattr(dut, f"rx{leg}_axis_tdata_i").value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps", period_high=PERIOD_PS // 2).start())
        cocotb.start_soon(self._clock_and_time())

        self.rx_source = [AxiStreamSource(stream_bus(dut, f"rx{leg}_axis"), dut.clk_i, dut.rst_ni,
                                          reset_active_level=False) for leg in range(2)]
        self.tx_sink = AxiStreamSink(stream_bus(dut, "tx_axis"), dut.clk_i, dut.rst_ni,
                                     reset_active_level=False)
        self.memory = PacketMemory(self, axi_bus(dut), dut.clk_i, dut.rst_ni)
        self.regs = AxiLiteMaster(axil_bus(dut), dut.clk_i, dut.rst_ni, reset_active_level=False)
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._mac_ready())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8):
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        self.dut.rst_ni.value = 1
        # The block leaves reset at the third rising edge with rst_ni high.
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        self.reset_edge = self.cycle

    # =========================================================================
    # Monitors
    # =========================================================================

    async def _monitor(self):
        dut = self.dut
        rx_open = [None, None]
        tx_open = None
        write_open = deque()
        write_bursts = deque()
        read_open = deque()
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle = self.cycle - 1
            if not int(dut.rst_ni.value):
                rx_open = [None, None]
                tx_open = None
                write_open.clear()
                write_bursts.clear()
                read_open.clear()
                self.memory_monitor.reset()
                continue

            # Receive legs
            for leg in range(2):
                if int(getattr(dut, f"rx{leg}_axis_tvalid_i").value):
                    keep = int(getattr(dut, f"rx{leg}_axis_tkeep_i").value)
                    data = int(getattr(dut, f"rx{leg}_axis_tdata_i").value).to_bytes(64, "little")
                    if rx_open[leg] is None:
                        rx_open[leg] = RxFrame(leg, b"", cycle, cycle, False, self.now(cycle))
                    rx_open[leg].data += data[:bin(keep).count("1")]
                    if int(getattr(dut, f"rx{leg}_axis_tlast_i").value):
                        rx_open[leg].last_cycle = cycle
                        rx_open[leg].mac_error = bool(int(getattr(dut, f"rx{leg}_axis_tuser_i").value))
                        self.rx.append(rx_open[leg])
                        rx_open[leg] = None

            # Transmit port
            tvalid = int(dut.tx_axis_tvalid_o.value)
            if tx_open is not None and not tvalid:
                self.violations.append(f"cycle {cycle}: tvalid dropped inside a frame")
            if tvalid and int(dut.tx_axis_tready_i.value):
                keep = int(dut.tx_axis_tkeep_o.value)
                count = bin(keep).count("1")
                last = int(dut.tx_axis_tlast_o.value)
                if keep != (1 << count) - 1 or (not last and count != 64):
                    self.violations.append(f"cycle {cycle}: tkeep {keep:#x} not contiguous")
                data = int(dut.tx_axis_tdata_o.value).to_bytes(64, "little")[:count]
                if tx_open is None:
                    tx_open = TxFrame(b"", cycle, cycle, self.now(cycle))
                tx_open.data += data
                if last:
                    tx_open.last_cycle = cycle
                    self.tx.append(tx_open)
                    tx_open = None

            # Packet memory writes
            if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
                burst = Burst(cycle, int(dut.m_axi_awaddr_o.value), int(dut.m_axi_awlen_o.value) + 1)
                self._check_axi_constants("aw", cycle)
                self.aw.append(burst)
                write_open.append(burst)
                self.memory_monitor.write_issued(cycle, burst.address)
            if int(dut.m_axi_wvalid_o.value) and int(dut.m_axi_wready_i.value):
                if not write_open:
                    self.violations.append(f"cycle {cycle}: W beat before its AW")
                else:
                    burst = write_open[0]
                    data = int(dut.m_axi_wdata_o.value).to_bytes(64, "little")
                    burst.data += data
                    burst.strobes.append(int(dut.m_axi_wstrb_o.value))
                    if int(dut.m_axi_wlast_o.value):
                        write_bursts.append(write_open.popleft())
                        self.memory_monitor.write_data(cycle, burst.address, burst.data)
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                if write_bursts:
                    burst = write_bursts.popleft()
                    burst.resp = int(dut.m_axi_bresp_i.value)
                    burst.done_cycle = cycle
                    self.memory_monitor.write_done(cycle, burst.address, burst.resp)

            # Packet memory reads
            if int(dut.m_axi_arvalid_o.value) and int(dut.m_axi_arready_i.value):
                burst = Burst(cycle, int(dut.m_axi_araddr_o.value), int(dut.m_axi_arlen_o.value) + 1)
                self._check_axi_constants("ar", cycle)
                self.ar.append(burst)
                read_open.append(burst)
                self.memory_monitor.read_issued(cycle, burst.address)
            if int(dut.m_axi_rvalid_i.value) and int(dut.m_axi_rready_o.value) and read_open:
                burst = read_open[0]
                burst.data += int(dut.m_axi_rdata_i.value).to_bytes(64, "little")
                resp = int(dut.m_axi_rresp_i.value)
                burst.resp = max(burst.resp or 0, resp)
                if int(dut.m_axi_rlast_i.value):
                    burst.done_cycle = cycle
                    read_open.popleft()
                    self.memory_monitor.read_done(cycle, burst.address)

            if int(dut.irq_o.value):
                self.irq_cycles.append(cycle)

            # A memory violation ends the test at once, whatever it checks later
            found = self.memory_monitor.new_errors()
            if found:
                self.violations += found
                raise AssertionError(f"packet memory monitor: {found[0]}")

    def _check_axi_constants(self, channel, cycle):
        dut = self.dut
        expected = {"id": 0, "size": 6, "burst": 1, "lock": 0, "cache": 3, "prot": 0}
        for name, value in expected.items():
            seen = int(getattr(dut, f"m_axi_{channel}{name}_o").value)
            if seen != value:
                self.violations.append(f"cycle {cycle}: {channel}{name} {seen} instead of {value}")

    def outstanding_reads(self):
        """Largest number of read bursts issued and not yet finished."""
        events = []
        for burst in self.ar:
            events.append((burst.cycle, 1))
            if burst.done_cycle is not None:
                events.append((burst.done_cycle, -1))
        level = peak = 0
        for _, step in sorted(events, key=lambda item: (item[0], item[1])):
            level += step
            peak = max(peak, level)
        return peak

    # =========================================================================
    # Transmit ready
    # =========================================================================

    def set_mac(self, gbps=100, overhead=24):
        """Ready follows a byte budget of a MAC at gbps, or is always high."""
        self.mac_rate = None if gbps is None else gbps / 8 * PERIOD_PS / 1000
        self.mac_overhead = overhead

    async def _mac_ready(self):
        dut = self.dut
        budget = 0.0
        while True:
            await RisingEdge(dut.clk_i)
            stalled = False
            if self.tx_stall is not None:
                stalled = next(self.tx_stall, False)
            if self.mac_rate is not None:
                if int(dut.tx_axis_tvalid_o.value) and int(dut.tx_axis_tready_i.value):
                    budget -= bin(int(dut.tx_axis_tkeep_o.value)).count("1")
                    if int(dut.tx_axis_tlast_o.value):
                        budget -= self.mac_overhead
                budget = min(budget + self.mac_rate, 128.0)
                stalled = stalled or budget < 0
            self.tx_sink.pause = stalled

    # =========================================================================
    # Receive stimulus
    # =========================================================================

    async def send_frame(self, leg, frame, mac_error=False):
        stream = AxiStreamFrame(frame, tuser=int(mac_error))
        await self.rx_source[leg].send(stream)

    async def play(self, schedule):
        """Send (cycle, leg, frame, mac_error) items at their cycles."""
        legs = [[], []]
        for item in sorted(schedule, key=lambda entry: entry[0]):
            legs[item[1]].append(item)
        tasks = [cocotb.start_soon(self._play_leg(leg, legs[leg])) for leg in range(2)]
        for task in tasks:
            await task

    async def _play_leg(self, leg, items):
        for cycle, _, frame, mac_error in items:
            while self.cycle < cycle:
                await RisingEdge(self.dut.clk_i)
            await self.send_frame(leg, frame, mac_error)
        await self.rx_source[leg].wait()

    async def wait_cycles(self, cycles):
        await ClockCycles(self.dut.clk_i, cycles)

    async def wait_until(self, condition, limit, step=16):
        for _ in range(0, limit, step):
            if condition():
                return True
            await ClockCycles(self.dut.clk_i, step)
        return condition()


# =============================================================================
# Register access
# =============================================================================

class Registers:
    def __init__(self, env):
        self.env = env
        self.master = env.regs

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value, strobes=0xF):
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        first = (strobes & -strobes).bit_length() - 1
        last = strobes.bit_length()
        response = await self.master.write(address + first, data[first:last])
        return int(response.resp)

    async def get(self, name):
        value, resp = await self.read(p.REGISTER_BY_NAME[name].address)
        assert resp == 0, f"{name} read answered {resp}"
        return value

    async def set(self, name, value):
        resp = await self.write(p.REGISTER_BY_NAME[name].address, value)
        assert resp == 0, f"{name} write answered {resp}"

    async def wait_init(self, limit=20000):
        for _ in range(limit // 64):
            if await self.get("STATUS") & 1:
                return
            await self.env.wait_cycles(64)
        raise AssertionError("INIT_DONE never set")

    async def write_strobed(self, address, value, strobes, prot=AxiProt.NONSECURE):
        """One write with any strobe pattern, contiguous or not."""
        write = self.master.write_if
        done = Event()
        write.in_flight_operations += 1
        write._idle.clear()
        await write.int_write_resp_command_queue.put(
            AxiLiteWriteRespCmd(address, 4, 1, prot, done))
        aw = write.aw_channel._transaction_obj()
        aw.awaddr = address
        aw.awprot = prot
        w = write.w_channel._transaction_obj()
        w.wdata = value & 0xFFFFFFFF
        w.wstrb = strobes
        await write.aw_channel.send(aw)
        await write.w_channel.send(w)
        await done.wait()
        return int(done.data.resp)

    async def configure(self, config):
        await self.set("BUF_BASE_LO", config.buf_base & 0xFFFFF800)
        await self.set("BUF_BASE_HI", config.buf_base >> 32)
        self.env.memory_monitor.set_base(config.buf_base & ~0x7FF)
        await self.set("PORT_RATE_LO", config.port_rate & 0xFFFFFFFF)
        await self.set("PORT_RATE_HI", config.port_rate >> 32)
        await self.set("PORT_OVERHEAD", config.port_overhead)
        await self.set("EGRESS_LATENCY", config.egress_latency)
        await self.set("RESYNC_K", config.resync_k)
        await self.set("STALE_WINDOW", config.stale_window)
        await self.set("LEG_HOLDOFF", config.leg_holdoff)
        await self.set("MAP_LIMIT", config.map_limit)
        await self.set("CTRL", config.rx_enable)

    # =========================================================================
    # Flow commands
    # =========================================================================

    async def flow_command(self, flow, command, expect_refused=False):
        await self.set("FLOW_SEL", flow)
        await self.set("FLOW_CMD", command)
        status = await self.flow_status(flow)
        for _ in range(2000):
            if not status & 4:
                break
            await self.env.wait_cycles(8)
            status = await self.flow_status(flow)
        assert bool(status & 8) == expect_refused, f"flow {flow} command {command} status {status:#x}"
        return status

    async def flow_status(self, flow=None):
        if flow is not None:
            await self.set("FLOW_SEL", flow)
        return await self.get("FLOW_STATUS")

    async def write_params(self, flow, params):
        for index, value in enumerate(params.to_regs()):
            await self.set(f"FLOW_PARAM{index}", value)
        await self.flow_command(flow, p.FLOW_WRITE)
        self.env.memory_monitor.set_ring(flow, params.ring_base, params.ring_size)

    async def read_params(self, flow):
        await self.flow_command(flow, p.FLOW_READ)
        return [await self.get(f"FLOW_PARAM{index}") for index in range(18)]

    async def wait_idle(self, flow, limit=200000):
        for _ in range(limit // 32):
            if not (await self.flow_status(flow)) & 2:
                return True
            await self.env.wait_cycles(32)
        return False

    # =========================================================================
    # Lookup table
    # =========================================================================

    async def stage(self, write):
        await self.set("LK_KEY_IP", write.key_ip)
        await self.set("LK_KEY_PORT", write.key_port)
        await self.set("LK_ENTRY", write.entry_reg)
        await self.set("LK_CMD", p.LK_STAGE)

    async def commit(self, writes):
        for write in writes:
            await self.stage(write)
        await self.set("IRQ_STATUS", 1 << p.IRQ_COMMIT_DONE)
        await self.set("LK_CMD", p.LK_COMMIT)
        for _ in range(1000):
            if await self.get("IRQ_STATUS") & (1 << p.IRQ_COMMIT_DONE):
                break
            await self.env.wait_cycles(4)
        else:
            raise AssertionError("COMMIT_DONE never set")
        await self.set("IRQ_STATUS", 1 << p.IRQ_COMMIT_DONE)
        self.env.table.commit(writes)
        self.env.memory_monitor.note_keys(writes)

    async def add_key(self, leg, dst_ip, dst_port, flow):
        from sps_model.parser import lookup_key
        writes = self.env.table.plan_insert(lookup_key(leg, dst_ip, dst_port), flow)
        assert writes is not None, "no cuckoo placement"
        await self.commit(writes)

    async def remove_key(self, leg, dst_ip, dst_port):
        from sps_model.parser import lookup_key
        await self.commit(self.env.table.plan_delete(lookup_key(leg, dst_ip, dst_port)))

    # =========================================================================
    # Counters
    # =========================================================================

    async def counter(self, group, index, leg=0, flow=0, clear=False):
        from sps_model.counters import cnt_sel
        await self.set("CNT_SEL", cnt_sel(group, index, leg, flow))
        await self.set("CNT_CMD", p.CNT_READ_CLEAR if clear else p.CNT_READ)
        for _ in range(1000):
            if not await self.get("CNT_STATUS") & 1:
                break
        else:
            raise AssertionError("CNT_STATUS.BUSY stuck")
        low = await self.get("CNT_DATA_LO")
        high = await self.get("CNT_DATA_HI")
        return high << 32 | low


# =============================================================================
# Bring-up
# =============================================================================

async def bring_up(env, config, flows, keys=True, enable=True):
    """Reset, initialize, configure and enable the flows; return the registers."""
    await env.start()
    registers = Registers(env)
    await registers.wait_init()
    await registers.configure(config)
    env.ready_cycle = env.cycle
    for flow in flows:
        await registers.write_params(flow.flow, flow.params)
        if enable:
            await registers.flow_command(flow.flow, p.FLOW_ENABLE)
    if keys:
        for flow in flows:
            for leg in range(2):
                await registers.add_key(leg, flow.rx_ip, flow.rx_port, flow.flow)

    # One frame per leg ends the frame treated as in progress at reset
    await env.play([(env.cycle + 2, leg, WARM_UP_FRAME, False) for leg in range(2)])
    return registers
