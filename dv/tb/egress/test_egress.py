# =============================================================================
# test_egress.py : egress unit testbench
# =============================================================================

import bisect
import collections
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamRead, AxiReadBus, AxiStreamBus, AxiStreamSink
from cocotbext.axi.constants import AxiResp
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.rtp import RTP
from scapy.packet import Raw

# =============================================================================
# Constants
# =============================================================================

CLOCK_PS = 2083

# Every test fails after this many cycles, so that a wait for the design
# that never ends is a failure and not a hang
WATCHDOG_CYCLES = 2_000_000
WATCHDOG_PS = WATCHDOG_CYCLES * CLOCK_PS
READ_LATENCY_NS = 500
MEMORY_BYTES = 1 << 26
BUF_BASE = 0x0000_5A3C_0200_0800
SLOT_BYTES = 2048
BEAT_BYTES = 64
MAX_READS = 64
FREE_QUEUE_DEPTH = 4

# Packed records, most significant field first
FLOW_PARAMS = [
    ("ring_base", 14), ("ring_log", 4), ("tick", 56), ("delay", 30),
    ("class_two", 1), ("rate_x", 46), ("rate_t", 46), ("tau", 32),
    ("nominal_len", 12), ("dst_mac", 48), ("src_mac", 48), ("vlan_en", 1),
    ("vlan_pcp", 3), ("vlan_vid", 12), ("src_ip", 32), ("dst_ip", 32),
    ("dscp", 6), ("src_port", 16), ("dst_port", 16), ("ssrc", 32),
]
DEPART = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("length", 12), ("adt", 64)]
FREE = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("word", 1), ("mask", 64),
        ("advance", 1)]
COUNT = [("flow", 9), ("transmitted", 1), ("bytes", 13), ("late_launch", 1)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    result = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        result[name] = (word >> shift) & ((1 << width) - 1)
    return result


def ceil_div(a, b):
    return -(-a // b)


def mac_text(value):
    return ":".join(f"{b:02x}" for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in value.to_bytes(4, "big"))


# =============================================================================
# Packet memory with read latency and error injection
# =============================================================================

class LatencyRam(AxiRamRead):
    """AxiRamRead that answers each burst a fixed time after its address and
    keeps any number of bursts in flight. Beats whose address is listed in
    error_beats are answered with SLVERR."""

    def __init__(self, bus, clock, reset, latency_ns, **kwargs):
        self.latency_ps = latency_ns * 1000
        self.error_beats = set()
        self._pending = collections.deque()
        self._pending_event = Event()
        self._respond_task = None
        super().__init__(bus, clock, reset, **kwargs)
        self.ar_channel.queue_occupancy_limit = 256
        self.r_channel.queue_occupancy_limit = 4

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._respond_task is not None:
                self._respond_task.cancel()
                self._respond_task = None
            self._pending.clear()
        elif self._respond_task is None:
            self._respond_task = cocotb.start_soon(self._respond())

    async def _process_read(self):
        while True:
            request = await self.ar_channel.recv()
            self._pending.append((get_sim_time("ps") + self.latency_ps, request))
            self._pending_event.set()

    async def _respond(self):
        while True:
            while not self._pending:
                self._pending_event.clear()
                await self._pending_event.wait()
            due, request = self._pending.popleft()
            wait = due - get_sim_time("ps")
            if wait > 0:
                await Timer(int(wait), "ps")
            address = int(request.araddr)
            beats = int(request.arlen) + 1
            for index in range(beats):
                beat_address = (address + index * self.byte_lanes) % self.size
                response = self.r_channel._transaction_obj()
                response.rid = int(request.arid)
                response.rlast = index == beats - 1
                response.rresp = (AxiResp.SLVERR if beat_address in self.error_beats
                                  else AxiResp.OKAY)
                response.rdata = int.from_bytes(self.read(beat_address, self.byte_lanes),
                                                "little")
                await self.r_channel.send(response)


# =============================================================================
# Testbench
# =============================================================================

class Packet:
    def __init__(self, flow, ext_seq, slot, length, datagram, expected, error_beat=None):
        self.flow = flow
        self.ext_seq = ext_seq
        self.slot = slot
        self.length = length
        self.datagram = datagram
        self.expected = expected
        self.error_beat = error_beat
        self.adt = None
        self.gap = 0


class Tb:
    def __init__(self, dut, seed=1):
        self.dut = dut

        # Clock low and reset asserted before the first evaluation, so that
        # no clock edge is seen outside reset from the random initial state
        dut.clk.set(Immediate(0))
        dut.rst_n.set(Immediate(0))
        self.rng = random.Random(seed + 1000 * (int(os.environ.get("SEED", "1")) - 1))
        self.log = dut._log
        self.flows = {}
        self.latency = 0
        self.next_slot = 0
        self.next_seq = collections.defaultdict(int)
        self.depart_queue = collections.deque()
        self.depart_event = Event()

        # Observations, one list entry per event in order
        self.cycle = 0
        self.now_trace = []
        self.accepted = []
        self.accept_cycles = []
        self.ar_log = []
        self.ar_cycles = []
        self.r_first_cycles = []
        self.r_last_cycles = []
        self.tx_first = []
        self.frees = []
        self.free_valid_cycles = []
        self.counts = []
        self.read_errors = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.rready_low_cycles = 0
        self.free_backlog = 0
        self.depart_ready_drops = 0

        dut.rst_n.value = 0
        dut.now_load.value = 0
        dut.now_start.value = 0
        dut.buf_base.value = BUF_BASE
        dut.egress_latency.value = 0
        dut.param_valid.value = 0
        dut.param_flow.value = 0
        dut.param.value = 0
        dut.depart_valid.value = 0
        dut.depart.value = 0
        dut.free_ready.value = 1
        self.clock = None

        self.ram = LatencyRam(AxiReadBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                              READ_LATENCY_NS, reset_active_level=False, size=MEMORY_BYTES)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "tx"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.ram.log.setLevel("WARNING")
        self.sink.log.setLevel("WARNING")
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._depart_driver())

    # -------------------------------------------------------------------------
    # Reset, time and configuration
    # -------------------------------------------------------------------------

    async def reset(self, now_start=0x0000_0012_3456_0000, cycles=8):
        self.dut.rst_n.value = 0
        if self.clock is None:
            # A falling reset edge clears registers of any power-up value
            # before the first clock edge
            await Timer(1, "ns")
            self.dut.rst_n.value = 1
            await Timer(1, "ns")
            self.dut.rst_n.value = 0
            await Timer(1, "ns")
            self.clock = cocotb.start_soon(
                Clock(self.dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start())
        self.dut.now_start.value = now_start
        self.dut.now_load.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.now_load.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def set_latency(self, latency):
        self.latency = latency
        self.dut.egress_latency.value = latency

    def random_flow_params(self, vlan=None):
        rng = self.rng
        return {
            "ring_base": rng.getrandbits(14), "ring_log": rng.randrange(2, 15),
            "tick": rng.getrandbits(56), "delay": rng.getrandbits(30),
            "class_two": rng.getrandbits(1), "rate_x": rng.getrandbits(46),
            "rate_t": rng.getrandbits(46), "tau": rng.getrandbits(32),
            "nominal_len": rng.getrandbits(12),
            "dst_mac": rng.getrandbits(48), "src_mac": rng.getrandbits(48),
            "vlan_en": rng.getrandbits(1) if vlan is None else int(vlan),
            "vlan_pcp": rng.getrandbits(3), "vlan_vid": rng.getrandbits(12),
            "src_ip": rng.getrandbits(32), "dst_ip": rng.getrandbits(32),
            "dscp": rng.getrandbits(6), "src_port": rng.getrandbits(16),
            "dst_port": rng.getrandbits(16), "ssrc": rng.getrandbits(32),
        }

    async def write_params(self, flow, params):
        self.flows[flow] = params
        self.dut.param_flow.value = flow
        self.dut.param.value = pack(FLOW_PARAMS, params)
        self.dut.param_valid.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.param_valid.value = 0

    async def setup_flows(self, count, vlan=None):
        flows = self.rng.sample(range(1, 511), count - 2) + [0, 511]
        for flow in flows:
            await self.write_params(flow, self.random_flow_params(vlan))
        return flows

    # -------------------------------------------------------------------------
    # Packets
    # -------------------------------------------------------------------------

    def make_packet(self, flow, length, zero_checksum=False, error_beat=None, ip_id=None):
        rng = self.rng
        params = self.flows[flow]
        ip = IP(src=ip_text(rng.getrandbits(32)), dst=ip_text(rng.getrandbits(32)),
                tos=rng.getrandbits(8), ttl=rng.randrange(1, 256), id=rng.getrandbits(16),
                flags="DF")
        if ip_id is not None:
            ip.id = ip_id(params, ip.tos, length, ip.ttl)
        udp = UDP(sport=rng.getrandbits(16), dport=rng.getrandbits(16))
        if zero_checksum:
            udp.chksum = 0
        rtp = RTP(version=2, payload_type=96, sequence=rng.getrandbits(16),
                  timestamp=rng.getrandbits(32), sourcesync=rng.getrandbits(32))
        payload = bytes(rng.getrandbits(8) for _ in range(length - 40))
        datagram = bytes(ip / udp / rtp / Raw(payload))
        assert len(datagram) == length

        # Expected frame, checksums computed by scapy from scratch
        original = IP(datagram)
        rtp_bytes = bytearray(bytes(original[UDP].payload))
        rtp_bytes[8:12] = params["ssrc"].to_bytes(4, "big")
        new_ip = IP(version=4, ihl=5, tos=(params["dscp"] << 2) | (original.tos & 3),
                    len=original.len, id=original.id, flags=original.flags,
                    frag=original.frag, ttl=original.ttl, proto=17,
                    src=ip_text(params["src_ip"]), dst=ip_text(params["dst_ip"]))
        new_udp = UDP(sport=params["src_port"], dport=params["dst_port"],
                      len=original[UDP].len)
        if original[UDP].chksum == 0:
            new_udp.chksum = 0
        if params["vlan_en"]:
            l2 = (Ether(dst=mac_text(params["dst_mac"]), src=mac_text(params["src_mac"]),
                        type=0x8100) /
                  Dot1Q(prio=params["vlan_pcp"], id=0, vlan=params["vlan_vid"], type=0x0800))
        else:
            l2 = Ether(dst=mac_text(params["dst_mac"]), src=mac_text(params["src_mac"]),
                       type=0x0800)
        expected = bytes(l2 / new_ip / new_udp / Raw(bytes(rtp_bytes)))

        slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % 16384
        ext_seq = self.next_seq[flow]
        self.next_seq[flow] = (ext_seq + self.rng.randrange(1, 4)) & 0xFFFF_FFFF

        # Slot contents past the datagram are noise and must never be sent
        address = (BUF_BASE + slot * SLOT_BYTES) % MEMORY_BYTES
        beats = ceil_div(length, BEAT_BYTES)
        noise = bytes(rng.getrandbits(8) for _ in range(beats * BEAT_BYTES - length))
        self.ram.write(address, datagram + noise)
        if error_beat is not None:
            self.ram.error_beats.add(address + error_beat * BEAT_BYTES)
        return Packet(flow, ext_seq, slot, length, datagram, expected, error_beat)

    def depart(self, packet, gap=0, adt=None):
        packet.gap = gap
        packet.adt = adt
        self.depart_queue.append(packet)
        self.depart_event.set()

    async def _depart_driver(self):
        dut = self.dut
        while True:
            while not self.depart_queue:
                self.depart_event.clear()
                await self.depart_event.wait()
            packet = self.depart_queue.popleft()
            for _ in range(packet.gap):
                await RisingEdge(dut.clk)
            if packet.adt is None:
                packet.adt = int(dut.now.value)
            else:
                while int(dut.now.value) < packet.adt:
                    await RisingEdge(dut.clk)
            dut.depart.value = pack(DEPART, {
                "flow": packet.flow, "ext_seq": packet.ext_seq, "slot": packet.slot,
                "length": packet.length, "adt": packet.adt})
            dut.depart_valid.value = 1
            while True:
                await FallingEdge(dut.clk)
                if dut.depart_ready.value and dut.rst_n.value:
                    break
            await RisingEdge(dut.clk)
            dut.depart_valid.value = 0

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------

    async def _monitor(self):
        dut = self.dut
        in_frame = False
        in_burst = False
        ready_seen = False
        active = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            now = int(dut.now.value)
            self.now_trace.append(now)
            cycle = len(self.now_trace) - 1

            if not dut.rst_n.value:
                for name in ("depart_ready", "m_axi_arvalid", "m_axi_rready", "tx_tvalid",
                             "free_valid", "cnt_valid", "read_error"):
                    assert not getattr(dut, name).value, f"{name} high in reset"
                in_frame = False
                in_burst = False
                ready_seen = False
                self.outstanding = 0
                self.free_backlog = 0
                active = 0
                continue
            active += 1

            depart_ready = bool(dut.depart_ready.value)
            depart_valid = bool(dut.depart_valid.value)
            if ready_seen and not depart_ready:
                self.depart_ready_drops += 1
            if depart_valid and depart_ready:
                self.accepted.append(unpack(DEPART, int(dut.depart.value)))
                self.accept_cycles.append(cycle)
                ready_seen = False
            else:
                ready_seen = depart_ready

            if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
                self.ar_log.append({name: int(getattr(dut, "m_axi_" + name).value) for name in
                                    ("arid", "araddr", "arlen", "arsize", "arburst", "arlock",
                                     "arcache", "arprot")})
                self.ar_cycles.append(cycle)
                self.outstanding += 1
                self.max_outstanding = max(self.max_outstanding, self.outstanding)

            rready = bool(dut.m_axi_rready.value)
            if not rready and active > 1:
                self.rready_low_cycles += 1
                assert self.free_backlog >= FREE_QUEUE_DEPTH, \
                    f"rready low with {self.free_backlog} FREE events queued"
            if dut.m_axi_rvalid.value and rready:
                if not in_burst:
                    self.r_first_cycles.append(cycle)
                in_burst = not dut.m_axi_rlast.value
                if dut.m_axi_rlast.value:
                    self.outstanding -= 1
                    self.free_backlog += 1
                    self.r_last_cycles.append(cycle)

            if dut.tx_tvalid.value and dut.tx_tready.value:
                if not in_frame:
                    self.tx_first.append((cycle, now))
                in_frame = not dut.tx_tlast.value

            if dut.free_valid.value:
                if len(self.free_valid_cycles) == len(self.frees):
                    self.free_valid_cycles.append(cycle)
                if dut.free_ready.value:
                    self.frees.append(unpack(FREE, int(dut.free.value)))
                    self.free_backlog -= 1
            if dut.cnt_valid.value:
                self.counts.append(unpack(COUNT, int(dut.cnt.value)))
            if dut.read_error.value:
                self.read_errors += 1

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    async def run_and_check(self, packets, timeout_cycles=200000):
        sent = [packet for packet in packets if packet.error_beat is None]
        frames = []
        waited = 0
        while len(frames) < len(sent) or len(self.frees) < len(packets):
            if not self.sink.empty():
                frames.append(await self.sink.recv(compact=False))
                continue
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < timeout_cycles, (
                f"timeout: {len(frames)} of {len(sent)} frames, "
                f"{len(self.frees)} of {len(packets)} FREE events")
        await self.cycles(50)
        assert self.sink.empty(), "frames beyond the expected ones"
        self.check_frames(sent, frames)
        self.check_departures(packets)
        self.check_counts(sent)
        return frames

    def check_frames(self, sent, frames):
        for index, (packet, frame) in enumerate(zip(sent, frames)):
            keep = frame.tkeep
            beats = ceil_div(len(keep), BEAT_BYTES)
            for beat in range(beats - 1):
                assert all(keep[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]), \
                    f"frame {index}: partial beat {beat} before the last"
            tail = keep[(beats - 1) * BEAT_BYTES:]
            used = sum(tail)
            assert all(tail[:used]) and not any(tail[used:]), \
                f"frame {index}: last beat keep not contiguous"
            frame.compact()
            got = bytes(frame.tdata)
            if got != packet.expected:
                header = 18 if self.flows[packet.flow]["vlan_en"] else 14
                diffs = [i for i in range(min(len(got), len(packet.expected)))
                         if got[i] != packet.expected[i]]
                raise AssertionError(
                    f"frame {index} flow {packet.flow} length {packet.length}: "
                    f"{len(got)} bytes, expected {len(packet.expected)}, header {header}, "
                    f"first differing bytes {diffs[:16]}: got "
                    f"{[hex(got[i]) for i in diffs[:4]]} expected "
                    f"{[hex(packet.expected[i]) for i in diffs[:4]]}")

    def check_departures(self, packets):
        assert len(self.accepted) == len(packets)
        assert len(self.ar_log) == len(packets)
        assert len(self.frees) == len(packets)
        for packet, accepted, ar, free in zip(packets, self.accepted, self.ar_log, self.frees):
            assert (accepted["flow"], accepted["ext_seq"]) == (packet.flow, packet.ext_seq)
            assert ar["araddr"] == BUF_BASE + packet.slot * SLOT_BYTES, "araddr"
            assert ar["arlen"] == ceil_div(packet.length, BEAT_BYTES) - 1, "arlen"
            assert (ar["arid"], ar["arsize"], ar["arburst"], ar["arlock"], ar["arcache"],
                    ar["arprot"]) == (0, 6, 1, 0, 3, 0), f"AR attributes {ar}"
            assert free == {"flow": packet.flow, "ext_seq": packet.ext_seq,
                            "slot": packet.slot, "word": 0, "mask": 0, "advance": 1}, \
                f"FREE {free} for flow {packet.flow} sequence {packet.ext_seq}"
        errors = sum(packet.error_beat is not None for packet in packets)
        assert self.read_errors == errors, f"{self.read_errors} read errors, expected {errors}"
        assert self.depart_ready_drops == 0, "depart_ready fell without a departure"

    def check_counts(self, sent):
        assert len(self.counts) == len(sent)
        assert len(self.tx_first) == len(sent)
        late = 0
        for packet, count, (cycle, now) in zip(sent, self.counts, self.tx_first):
            assert count["flow"] == packet.flow
            assert count["transmitted"] == 1
            assert count["bytes"] == len(packet.expected)
            expected_late = False
            if self.latency:
                launch = packet.adt + self.latency
                assert now >= launch, f"flow {packet.flow} launched {launch - now} ns early"
                due = bisect.bisect_left(self.now_trace, launch)
                expected_late = cycle > due
            assert count["late_launch"] == int(expected_late), (
                f"flow {packet.flow} sequence {packet.ext_seq}: late_launch "
                f"{count['late_launch']}, expected {int(expected_late)}")
            late += expected_late
        return late


# =============================================================================
# Helpers
# =============================================================================

def random_tready(rng, busy):
    while True:
        yield rng.random() < busy


def edge_lengths():
    lengths = set(range(40, 72)) | set(range(104, 132)) | {127, 128, 129, 192, 1000}
    lengths |= set(range(1980, 2049))
    return sorted(lengths)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_rewrite_random(dut):
    """Random lengths, flows and tagging under a random tready"""
    tb = Tb(dut, seed=11)
    await tb.reset()
    flows = await tb.setup_flows(24)
    tb.sink.set_pause_generator(random_tready(tb.rng, 0.3))
    tb.dut.free_ready.value = 1
    packets = []
    for _ in range(300):
        length = tb.rng.choice([tb.rng.randrange(40, 2049), tb.rng.randrange(40, 200)])
        packet = tb.make_packet(tb.rng.choice(flows), length,
                                zero_checksum=tb.rng.random() < 0.1)
        tb.depart(packet, gap=tb.rng.choice([0, 0, 1, 5, 30]))
        packets.append(packet)
    await tb.run_and_check(packets)


def header_sum(params, tos, length, ip_id, ttl):
    """Sum of the rewritten IPv4 header words, checksum excluded."""
    words = [0x4500 | (params["dscp"] << 2) | (tos & 3), length, ip_id, 0x4000,
             (ttl << 8) | 17, params["src_ip"] >> 16, params["src_ip"] & 0xFFFF,
             params["dst_ip"] >> 16, params["dst_ip"] & 0xFFFF]
    return sum(words)


def carrying_id(params, tos, length, ttl):
    """An IP ID whose header sum carries again when its carry is folded."""
    base = header_sum(params, tos, length, 0, ttl)
    for ip_id in range(0x10000):
        total = base + ip_id
        if (total & 0xFFFF) + (total >> 16) > 0xFFFF:
            return ip_id
    raise AssertionError("no IP ID makes the fold carry")


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_checksum_carries(dut):
    """IPv4 header sums whose end-around carry itself carries"""
    tb = Tb(dut, seed=13)
    await tb.reset()
    flows = await tb.setup_flows(2)
    packets = []
    for flow in flows:
        for length in (40, 110, 1500):
            packet = tb.make_packet(flow, length, ip_id=carrying_id)
            tb.depart(packet)
            packets.append(packet)
    await tb.run_and_check(packets)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_edge_lengths(dut):
    """Every length around the beat and header boundaries, tagged and untagged"""
    tb = Tb(dut, seed=12)
    await tb.reset()
    untagged = tb.rng.randrange(1, 511)
    tagged = untagged ^ 0x100
    await tb.write_params(untagged, tb.random_flow_params(vlan=False))
    await tb.write_params(tagged, tb.random_flow_params(vlan=True))
    tb.sink.set_pause_generator(random_tready(tb.rng, 0.2))
    packets = []
    for length in edge_lengths():
        for flow in (untagged, tagged):
            packet = tb.make_packet(flow, length, zero_checksum=(length % 7 == 0))
            tb.depart(packet)
            packets.append(packet)
    await tb.run_and_check(packets)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_param_update(dut):
    """Parameters of an idle flow rewritten while other flows transmit"""
    tb = Tb(dut, seed=22)
    await tb.reset()
    flows = await tb.setup_flows(4)
    idle = tb.rng.choice([flow for flow in range(1, 511) if flow not in flows])
    await tb.write_params(idle, tb.random_flow_params(vlan=False))
    packets = []
    for _ in range(40):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 2049))
        tb.depart(packet, gap=tb.rng.randrange(0, 10))
        packets.append(packet)
    await tb.cycles(200)
    await tb.write_params(idle, tb.random_flow_params(vlan=True))
    for _ in range(40):
        flow = tb.rng.choice(flows + [idle])
        packet = tb.make_packet(flow, tb.rng.randrange(40, 2049))
        tb.depart(packet, gap=tb.rng.randrange(0, 10))
        packets.append(packet)
    await tb.run_and_check(packets)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_fast_memory(dut):
    """Read data in the cycles right after the address, back to back"""
    tb = Tb(dut, seed=23)
    tb.ram.latency_ps = 0
    await tb.reset()
    flows = await tb.setup_flows(6)
    tb.sink.set_pause_generator(random_tready(tb.rng, 0.1))
    packets = []
    for _ in range(150):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.choice([40, 64, 110, 2048]))
        tb.depart(packet, gap=tb.rng.choice([0, 0, 3]))
        packets.append(packet)
    await tb.run_and_check(packets)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_outstanding_reads(dut):
    """Short packets reach 64 reads in flight against 500 ns memory latency"""
    tb = Tb(dut, seed=13)
    await tb.reset()
    flows = await tb.setup_flows(8)
    packets = []
    for _ in range(400):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 129))
        tb.depart(packet)
        packets.append(packet)
    await tb.run_and_check(packets)
    tb.log.info("reads in flight at most %d", tb.max_outstanding)
    assert tb.max_outstanding == MAX_READS


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_departure_rate(dut):
    """128-byte frames offered every four cycles are all taken in time"""
    tb = Tb(dut, seed=14)
    await tb.reset()
    flows = await tb.setup_flows(4, vlan=False)
    packets = []
    for _ in range(300):
        packet = tb.make_packet(tb.rng.choice(flows), 110)
        tb.depart(packet, gap=3)
        packets.append(packet)
    await tb.run_and_check(packets)
    spacing = [b - a for a, b in zip(tb.accept_cycles, tb.accept_cycles[1:])]
    tb.log.info("departure spacing %d to %d cycles", min(spacing), max(spacing))
    assert max(spacing) <= 4, "departures held back"
    frame_gaps = [b[0] - a[0] for a, b in zip(tb.tx_first[10:], tb.tx_first[11:])]
    assert max(frame_gaps) <= 4, "transmit fell behind"


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_read_errors(dut):
    """Errored bursts are dropped, freed and reported, and traffic goes on"""
    tb = Tb(dut, seed=15)
    await tb.reset()
    flows = await tb.setup_flows(12)
    tb.sink.set_pause_generator(random_tready(tb.rng, 0.2))
    packets = []
    for index in range(160):
        length = tb.rng.choice([40, 50, 64, 110, 128, 500, 1500, 2048,
                                tb.rng.randrange(40, 2049)])
        beats = ceil_div(length, BEAT_BYTES)
        error_beat = None
        if index % 4 == 1:
            error_beat = tb.rng.choice([0, beats - 1, tb.rng.randrange(beats)])
        packet = tb.make_packet(tb.rng.choice(flows), length, error_beat=error_beat)
        tb.depart(packet, gap=tb.rng.choice([0, 2, 20]))
        packets.append(packet)
    await tb.run_and_check(packets)
    assert tb.read_errors == 40


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_free_backpressure(dut):
    """FREE held back: rready falls only with the FREE queue full, nothing is lost"""
    tb = Tb(dut, seed=16)
    await tb.reset()
    flows = await tb.setup_flows(6)

    async def free_pattern():
        while True:
            tb.dut.free_ready.value = 0
            await tb.cycles(tb.rng.randrange(50, 400))
            tb.dut.free_ready.value = 1
            await tb.cycles(tb.rng.randrange(1, 30))

    pattern = cocotb.start_soon(free_pattern())
    packets = []
    for _ in range(200):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 300))
        tb.depart(packet)
        packets.append(packet)
    await tb.run_and_check(packets)
    pattern.cancel()
    tb.dut.free_ready.value = 1
    tb.log.info("rready low in %d cycles", tb.rready_low_cycles)
    assert tb.rready_low_cycles > 0


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_launch_hold(dut):
    """With the hold on, every packet leaves in the first cycle of its launch time"""
    tb = Tb(dut, seed=17)
    # Start just below a carry out of the lower 16 time bits
    boundary = 0x0000_00AB_CDEF_0000
    await tb.reset(now_start=boundary - 6000)
    flows = await tb.setup_flows(6)
    tb.set_latency(1500)
    packets = []

    # Launch times on both sides of the carry
    for offset in (-9, -1, 0, 7, 15):
        packet = tb.make_packet(tb.rng.choice(flows), 40)
        tb.depart(packet, adt=boundary + offset - 1500)
        packets.append(packet)

    previous_beats = 1
    for _ in range(120):
        length = tb.rng.randrange(40, 2049)
        packet = tb.make_packet(tb.rng.choice(flows), length)
        # Departures no closer than the frame before them takes on the port
        tb.depart(packet, gap=previous_beats + tb.rng.randrange(0, 100))
        packets.append(packet)
        previous_beats = ceil_div(length + 18, BEAT_BYTES)
    await tb.run_and_check(packets)
    assert all(count["late_launch"] == 0 for count in tb.counts)
    assert tb.now_trace[-1] >> 16 > tb.now_trace[0] >> 16


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_late_launch_stall(dut):
    """Packets spaced 200 ns, launch 600 ns after departure, tready low across three launches"""
    tb = Tb(dut, seed=18)
    await tb.reset()
    flows = await tb.setup_flows(4, vlan=True)
    tb.set_latency(600)
    start = tb.now_trace[-1] + 200
    packets = []
    for index in range(60):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.choice([110, 600, 1400]))
        tb.depart(packet, adt=start + 200 * index)
        packets.append(packet)

    # tready is low while now is in [stall_start, stall_end)
    stall_start = start + 600 + 200 * 20 + 50
    stall_end = stall_start + 600

    async def stall():
        while tb.now_trace[-1] < stall_start:
            await RisingEdge(tb.dut.clk)
        tb.sink.pause = True
        while tb.now_trace[-1] < stall_end:
            await RisingEdge(tb.dut.clk)
        tb.sink.pause = False

    cocotb.start_soon(stall())
    await tb.run_and_check(packets)
    held = sum(stall_start <= packet.adt + 600 < stall_end for packet in packets)
    late = sum(count["late_launch"] for count in tb.counts)
    tb.log.info("%d late launches, %d launch times inside the stall", late, held)
    assert held == 3
    assert late == held


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_late_data(dut):
    """A launch time shorter than the memory latency makes every packet late"""
    tb = Tb(dut, seed=19)
    await tb.reset()
    flows = await tb.setup_flows(4)
    tb.set_latency(300)
    tb.sink.set_pause_generator(random_tready(tb.rng, 0.1))
    packets = []
    for _ in range(40):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 2049))
        tb.depart(packet, gap=tb.rng.randrange(0, 400))
        packets.append(packet)
    await tb.run_and_check(packets)
    assert all(count["late_launch"] == 1 for count in tb.counts)


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_latency(dut):
    """Pipeline latencies of an idle egress"""
    tb = Tb(dut, seed=20)
    await tb.reset()
    flows = await tb.setup_flows(2, vlan=False)
    packets = []
    for length in (40, 110, 1000, 2048):
        packet = tb.make_packet(flows[0], length)
        tb.depart(packet, gap=600)
        packets.append(packet)
    await tb.run_and_check(packets)
    for index, packet in enumerate(packets):
        beats = ceil_div(packet.length, BEAT_BYTES)
        to_ar = tb.ar_cycles[index] - tb.accept_cycles[index]
        to_free = tb.free_valid_cycles[index] - tb.r_last_cycles[index]
        to_tx = tb.tx_first[index][0] - tb.r_first_cycles[index]
        tb.log.info("length %d: departure to AR %d, last R to FREE %d, first R to first "
                    "transmit %d cycles", packet.length, to_ar, to_free, to_tx)
        assert to_ar == 3
        assert to_free == 2
        assert to_tx == 9 + beats


@cocotb.test(timeout_time=WATCHDOG_PS, timeout_unit="ps")
async def test_reset_mid_traffic(dut):
    """Reset with reads in flight, then traffic from the first cycle after it"""
    tb = Tb(dut, seed=21)
    await tb.reset()
    flows = await tb.setup_flows(6)
    for _ in range(40):
        tb.depart(tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 2049)))
    await tb.cycles(400)

    tb.dut.rst_n.value = 0
    tb.depart_queue.clear()
    await tb.cycles(1)
    tb.dut.depart_valid.value = 0
    await tb.cycles(10)
    while not tb.sink.empty():
        tb.sink.recv_nowait()
    tb.ram.error_beats.clear()
    for name in ("accepted", "accept_cycles", "ar_log", "ar_cycles", "r_first_cycles",
                 "r_last_cycles", "tx_first", "frees", "free_valid_cycles", "counts"):
        getattr(tb, name).clear()
    tb.read_errors = 0
    tb.depart_ready_drops = 0
    tb.max_outstanding = 0
    tb.dut.rst_n.value = 1

    # A departure waits at the port from the first cycle after reset
    packets = []
    for flow in flows:
        await tb.write_params(flow, tb.flows[flow])
    for _ in range(60):
        packet = tb.make_packet(tb.rng.choice(flows), tb.rng.randrange(40, 2049))
        tb.depart(packet)
        packets.append(packet)
    await tb.run_and_check(packets)


# =============================================================================
# Runner
# =============================================================================

def test_egress():
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    here = Path(__file__).resolve().parent
    if str(here) not in sys.path:
        sys.path.insert(0, str(here))
    root = here.parents[2]
    import sim_options
    build_dir = sim_options.build_root() / "egress" / "sim"
    sources = [root / "rtl" / "pkg" / "sps_pkg.sv",
               root / "rtl" / "common" / "sps_fifo.sv",
               root / "rtl" / "common" / "sps_ram_1r1w.sv",
               root / "rtl" / "egress" / "sps_egress_pkg.sv",
               root / "rtl" / "egress" / "sps_egress_queue.sv",
               root / "rtl" / "egress" / "sps_egress_reader.sv",
               root / "rtl" / "egress" / "sps_egress_editor.sv",
               root / "rtl" / "egress" / "sps_egress_buffer.sv",
               root / "rtl" / "egress" / "sps_egress_launch.sv",
               root / "rtl" / "egress" / "sps_egress.sv",
               here / "tb_egress.sv",
               root / "formal" / "sps_fifo_sva.sv",
               root / "formal" / "sps_egress_reader_sva.sv"]
    runner = get_runner("verilator")
    runner.build(sources=sources,
                 includes=[root / "rtl" / "common"],
                 hdl_toplevel="tb_egress",
                 build_dir=build_dir,
                 build_args=sim_options.build_args(),
                 timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_egress",
                          test_module="test_egress",
                          build_dir=build_dir,
                          seed=sim_options.seed(),
                          plusargs=sim_options.plusargs("egress"),
                          testcase=os.environ.get("TESTCASE") or None)
    tests, failed = get_results(results)
    assert tests > 0, "no test ran"
    assert failed == 0, f"{failed} of {tests} egress tests failed"


if __name__ == "__main__":
    test_egress()
