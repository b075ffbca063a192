# =============================================================================
# traffic.py : RTP flows, frame schedules and captures
# =============================================================================

import json
import math
import subprocess
from dataclasses import dataclass, field
from fractions import Fraction

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.rtp import RTP
from scapy.utils import wrpcap

from env import PERIOD_PS
from sps_model.egress import udp_checksum_full
from sps_model.fixed import tick_for_hz, to_rate
from sps_model.params import FlowParams

LINE_GBPS = 100
WIRE_OVERHEAD = 24


def ip_text(value):
    return ".".join(str(value >> shift & 0xFF) for shift in (24, 16, 8, 0))


def wire_cycles(frame_bytes, gbps=LINE_GBPS):
    """Cycles a frame occupies on a line of gbps, FCS, preamble and gap included."""
    ns = (frame_bytes + WIRE_OVERHEAD) * 8 / gbps
    return ns * 1000 / PERIOD_PS


# =============================================================================
# Flows
# =============================================================================

@dataclass
class RtpFlow:
    """One flow as sent by its source on both legs and as configured."""

    flow: int
    rx_ip: int
    rx_port: int
    params: FlowParams
    ssrc: int = 0x10000
    clock_hz: int = 90_000
    payload: int = 70
    vlan: int = None
    seq: int = 0
    timestamp: int = 0
    sent: list = field(default_factory=list)
    template: bytearray = field(default=None, repr=False)

    def frame(self, seq=None, timestamp=None, ssrc=None, payload=None):
        seq = self.seq if seq is None else seq
        timestamp = self.timestamp if timestamp is None else timestamp
        ssrc = self.ssrc if ssrc is None else ssrc
        size = self.payload if payload is None else payload
        ether = Ether(dst="01:00:5e:00:00:01", src="02:00:00:00:00:0a")
        if self.vlan is not None:
            ether = ether / Dot1Q(vlan=self.vlan)
        body = bytes((seq + index) & 0xFF for index in range(size))
        packet = (ether / IP(src="10.1.0.1", dst=ip_text(self.rx_ip), ttl=32)
                  / UDP(sport=5000, dport=self.rx_port)
                  / RTP(sequence=seq & 0xFFFF, timestamp=timestamp & 0xFFFFFFFF,
                        sourcesync=ssrc, payload_type=96) / body)
        return bytes(packet)

    def quick_frame(self, seq, timestamp):
        """The frame of frame(seq, timestamp), patched into a template built once.

        Scapy takes milliseconds a frame, which dominates runs of ten thousand
        frames, so only the sequence number, timestamp, payload and UDP
        checksum are written here.
        """
        if self.template is None:
            self.template = bytearray(self.frame(seq=0, timestamp=0))
        data = bytearray(self.template)
        ip = 18 if self.vlan is not None else 14
        rtp = ip + 28
        data[rtp + 2:rtp + 4] = (seq & 0xFFFF).to_bytes(2, "big")
        data[rtp + 4:rtp + 8] = (timestamp & 0xFFFFFFFF).to_bytes(4, "big")
        data[rtp + 12:] = bytes((seq + index) & 0xFF for index in range(self.payload))
        data[ip + 26:ip + 28] = udp_checksum_full(data[ip:]).to_bytes(2, "big")
        return bytes(data)

    def next(self, ticks):
        frame = self.frame()
        self.seq = (self.seq + 1) & 0xFFFF
        self.timestamp = (self.timestamp + ticks) & 0xFFFFFFFF
        return frame


def make_flow(flow, delay=4_000, ring_log=6, rate_x=0.08, rate_t=0.1, tau=2_000,
              payload=70, class_two=0, vlan_en=0, clock_hz=10_000_000, ring_base=None):
    """A flow whose output headers identify it: 239.200.F.F, port 20000 + F."""
    ring_base = flow * 64 if ring_base is None else ring_base
    frame_len = 14 + 20 + 8 + 12 + payload
    params = FlowParams(
        ring_base=ring_base, ring_log=ring_log, class_two=class_two, vlan_en=vlan_en,
        tick=tick_for_hz(clock_hz), delay=delay, rate_x=to_rate(rate_x), rate_t=to_rate(rate_t),
        tau=tau, nominal_len=frame_len + (4 if vlan_en else 0), vlan_pcp=3, vlan_vid=100 + flow,
        dst_mac=0x01005E400000 | flow, src_mac=0x020000AA0000 | flow,
        src_ip=0x0A640000 | flow, dst_ip=0xEFC80000 | (flow << 8) | (flow & 0xFF),
        src_port=10000 + flow, dst_port=20000 + flow, ssrc=0xC0DE0000 | flow, dscp=flow % 64)
    return RtpFlow(flow, 0xEF010000 | flow, 5004 + 2 * flow, params, ssrc=0x5000 + flow,
                   clock_hz=clock_hz, payload=payload)


# =============================================================================
# Schedules
# =============================================================================

def paced(flows, count, interval_cycles, start, legs=(0, 1), skew=(0, 0), drop=None):
    """Round-robin packets of the flows, one every interval on each leg.

    Timestamps follow the send cycle at each flow's clock rate, so the mapped
    time of every packet stays a constant distance from its arrival.
    drop(leg, flow, index) returns True for a copy that the leg loses.
    """
    schedule = []
    position = float(start)
    for index in range(count):
        for flow in flows:
            ns = int(position) * 25 // 12
            timestamp = flow.timestamp + ns * flow.clock_hz // 10**9
            frame = flow.frame(seq=flow.seq, timestamp=timestamp)
            flow.seq = (flow.seq + 1) & 0xFFFF
            for leg in legs:
                if drop is not None and drop(leg, flow, index):
                    continue
                schedule.append((int(position) + skew[leg], leg, frame, False))
            position += interval_cycles
    return schedule


def weighted_order(weights, count):
    """Smooth weighted round robin over the flows, count picks."""
    credit = [0] * len(weights)
    total = sum(weights)
    order = []
    for _ in range(count):
        for index, weight in enumerate(weights):
            credit[index] += weight
        pick = max(range(len(weights)), key=lambda index: credit[index])
        credit[pick] -= total
        order.append(pick)
    return order


def frame_slot_ns(frame_bytes, gbps=LINE_GBPS):
    """Time of one frame on the line, FCS, preamble and gap included."""
    return Fraction((frame_bytes + WIRE_OVERHEAD) * 8, gbps)


def line_rate(env, flows, weights, count, start, legs=(0,), leg_offset=2, frame_bytes=124):
    """Frames at the line rate, flows picked by weight, timestamps at each flow's clock.

    Frame k starts in cycle start + floor(k x slot / cycle), where the cycle
    is the 25/12 ns step of sys_time_i, so the offered rate is exactly the
    rate of a port that carries frame_bytes + 24 bytes per frame. Copies on
    further legs follow leg_offset cycles apart.
    """
    cycles_per_frame = frame_slot_ns(frame_bytes) * 12 / 25
    schedule = []
    for number, pick in enumerate(weighted_order(weights, count)):
        flow = flows[pick]
        cycle = start + math.floor(number * cycles_per_frame)
        timestamp = flow.timestamp + env.now(cycle) * flow.clock_hz // 10**9
        frame = flow.quick_frame(flow.seq, timestamp)
        if number % 1_000 < len(flows):
            assert frame == flow.frame(seq=flow.seq, timestamp=timestamp), "quick frame differs"
        flow.seq = (flow.seq + 1) & 0xFFFF
        for index, leg in enumerate(legs):
            schedule.append((cycle + index * leg_offset, leg, frame, False))
    return schedule


def ring_log_for(packets_per_ns, delay, skew, latency):
    """Smallest ring of the datasheet's rule N >= r x (DELAY + skew + latency) + 2."""
    needed = packets_per_ns * (delay + skew + latency) + 2
    return max(2, math.ceil(math.log2(needed)))


def spaced(schedule):
    """Delay frames of one leg that would overlap the previous frame."""
    result = []
    busy = {0: 0, 1: 0}
    for cycle, leg, frame, error in sorted(schedule, key=lambda item: (item[0], item[1])):
        cycle = max(cycle, busy[leg])
        result.append((cycle, leg, frame, error))
        busy[leg] = cycle + math.ceil(len(frame) / 64)
    return result


# =============================================================================
# Captures
# =============================================================================

def write_capture(path, frames, period_ns=PERIOD_PS / 1000):
    packets = []
    for frame in frames:
        packet = Ether(frame.data)
        packet.time = frame.first_cycle * period_ns * 1e-9
        packets.append(packet)
    wrpcap(str(path), packets)


def tshark_fields(path, ports):
    """Decode a capture with tshark and return one dict of fields per frame."""
    decode = []
    for port in sorted(set(ports)):
        decode += ["-d", f"udp.port=={port},rtp"]
    fields = ["frame.len", "eth.dst", "eth.src", "vlan.id", "vlan.priority", "ip.src", "ip.dst",
              "ip.dsfield.dscp", "ip.checksum.status", "udp.srcport", "udp.dstport",
              "udp.checksum.status", "rtp.seq", "rtp.timestamp", "rtp.ssrc"]
    command = ["tshark", "-r", str(path), "-o", "ip.check_checksum:TRUE",
               "-o", "udp.check_checksum:TRUE", "-T", "json"] + decode
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    frames = json.loads(output) if output.strip() else []
    result = []
    for frame in frames:
        layers = frame["_source"]["layers"]
        flat = {}

        def walk(node):
            if isinstance(node, dict):
                for key, value in node.items():
                    if isinstance(value, str) and key in fields:
                        flat.setdefault(key, value)
                    walk(value)
            elif isinstance(node, list):
                for value in node:
                    walk(value)

        walk(layers)
        result.append(flat)
    return result
