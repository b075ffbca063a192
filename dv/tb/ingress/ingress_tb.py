# =============================================================================
# ingress_tb.py : shared helpers of the ingress unit testbenches
# =============================================================================

import random
import sys
from pathlib import Path

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.layers.rtp import RTP
from scapy.packet import Raw

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from sps_h3_table import H3_ROWS  # noqa: E402

CLOCK_NS = 2

# Every test fails after this many cycles, so that a wait for the design
# that never ends is a failure and not a hang
WATCHDOG_CYCLES = 2_000_000
WATCHDOG_NS = WATCHDOG_CYCLES * CLOCK_NS
BEAT_BYTES = 64
LEGBUF_BEATS = 512
DESC_FIFO_DEPTH = 256
MIN_DGRAM = 40
MAX_DGRAM = 2048
MIN_FRAME = 60


# -----------------------------------------------------------------------------
# Packed structs, fields listed from the most significant
# -----------------------------------------------------------------------------

class Struct:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


RX_DESC = Struct(("leg", 1), ("dst_ip", 32), ("dst_port", 16), ("seq", 16), ("timestamp", 32),
                 ("ssrc", 32), ("length", 12), ("buf_ptr", 9), ("arrival", 64))
LK_EVENT = Struct(("kind", 2), ("hit", 1), ("flow", 9), ("cmd", 2), ("desc", RX_DESC.width))
LK_ENTRY = Struct(("valid", 1), ("key", 49), ("flow", 9))
LK_STAGE = Struct(("way", 2), ("index", 10), ("entry", LK_ENTRY.width))
FLOW_CMD = Struct(("cmd", 2), ("flow", 9))
LEG_COUNT = Struct(("leg", 1), ("counter", 4))
DECISION = Struct(("kind", 2), ("cmd", 2), ("leg", 1), ("buf_ptr", 9), ("length", 12),
                  ("flow", 9), ("ext_seq", 32), ("slot", 14), ("timestamp", 32),
                  ("arrival", 64), ("start", 1), ("resync", 1))
WRITTEN = Struct(("is_cmd", 1), ("cmd", 2), ("flow", 9), ("ext_seq", 32), ("slot", 14),
                 ("length", 12), ("timestamp", 32), ("arrival", 64), ("start", 1),
                 ("resync", 1), ("error", 1))
GLOBAL_CFG = Struct(("rx_enable", 1), ("buf_base", 48), ("port_rate", 46), ("port_overhead", 8),
                    ("egress_latency", 16), ("resync_k", 4), ("stale_window", 32),
                    ("leg_holdoff", 32), ("map_limit", 32))

LK_PACKET, LK_COMMAND = 0, 1
FLOW_CMD_NONE, FLOW_CMD_ENABLE, FLOW_CMD_DISABLE = 0, 1, 2
DEC_DROP, DEC_ACCEPT, DEC_COMMAND = 0, 1, 2

RXC = {
    "FRAME": 0, "MAC_ERROR": 1, "NOT_IPV4": 2, "OPTIONS": 3, "FRAGMENT": 4, "NOT_UDP": 5,
    "CHECKSUM": 6, "LENGTH": 7, "NOT_RTP": 8, "BUF_OVERFLOW": 9, "DESC_OVERFLOW": 10,
    "NOT_READY": 11, "LOOKUP_MISS": 12, "DISABLED": 13,
}
RXC_NAME = {value: name for name, value in RXC.items()}


def value_of(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


# -----------------------------------------------------------------------------
# Clock and reset
# -----------------------------------------------------------------------------

def start_clock(dut):
    # Reset is asserted before the first rising edge, because the state
    # starts random and the assertions are enabled outside reset
    dut.rst_ni.set(Immediate(0))
    dut.clk_i.set(Immediate(0))
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)


async def reset(dut, cycles=5):
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def next_cycle(dut):
    """Drive point of the next cycle (just after its rising edge)."""
    await RisingEdge(dut.clk_i)


async def sample_point(dut):
    """Sample point of the current cycle (its falling edge)."""
    await FallingEdge(dut.clk_i)


# -----------------------------------------------------------------------------
# Lookup key and H3 index
# -----------------------------------------------------------------------------

def lookup_key(leg, dst_ip, dst_port):
    return (leg & 1) << 48 | (dst_ip & 0xFFFFFFFF) << 16 | (dst_port & 0xFFFF)


def h3_index(way, key):
    index = 0
    for bit in range(49):
        if key >> bit & 1:
            index ^= H3_ROWS[way][bit]
    return index


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------

def rtp_frame(payload_len=60, vlan=False, seq=1, timestamp=1000, ssrc=0x11223344,
              dst_ip="239.1.2.3", dst_port=5004, rtp_version=2, ip_fields=None,
              udp_fields=None, pad_to=None, trailer=b""):
    """Ethernet frame (no FCS) of an RTP datagram of payload_len RTP payload bytes."""
    l2 = Ether(dst="01:00:5e:01:02:03", src="02:00:00:00:00:01")
    if vlan:
        l2 = l2 / Dot1Q(vlan=100, prio=5)
    ip = IP(src="10.0.0.1", dst=dst_ip, ttl=64, **(ip_fields or {}))
    udp = UDP(sport=4000, dport=dst_port, **(udp_fields or {}))
    rtp = RTP(version=rtp_version, payload_type=96, sequence=seq, timestamp=timestamp,
              sourcesync=ssrc)
    payload = bytes((index * 7 + seq) & 0xFF for index in range(payload_len))
    frame = bytes(l2 / ip / udp / rtp / Raw(payload)) + trailer
    if pad_to is not None and len(frame) < pad_to:
        frame += bytes(pad_to - len(frame))
    return frame


def datagram_frame(length, vlan=False, **kwargs):
    """RTP frame whose IPv4 datagram is exactly length bytes, padded to 60."""
    return rtp_frame(payload_len=length - 40, vlan=vlan, pad_to=MIN_FRAME, **kwargs)


def other_frame(kind, vlan=False):
    """Frames that fail one check each."""
    l2 = Ether(dst="01:00:5e:01:02:03", src="02:00:00:00:00:01")
    if vlan:
        l2 = l2 / Dot1Q(vlan=7)
    body = bytes(range(64))
    if kind == "arp":
        frame = bytes(l2 / ARP())
    elif kind == "ipv6_type":
        frame = bytes(Ether(type=0x86DD) / Raw(body))
    elif kind == "qinq":
        frame = bytes(Ether() / Dot1Q(vlan=3) / Dot1Q(vlan=4) / IP(dst="239.0.0.1") / UDP()
                      / RTP() / Raw(body[:20]))
    elif kind == "short_udp":
        frame = bytes(l2 / IP(dst="239.1.1.1") / UDP(dport=5004) / Raw(b"\x80" * 8))
    elif kind == "tcp":
        frame = bytes(l2 / IP(dst="239.1.1.1") / TCP() / Raw(body))
    else:
        raise ValueError(kind)
    return frame.ljust(MIN_FRAME, b"\0")


def patch(frame, offset, data):
    """Overwrite bytes of a frame without fixing any checksum."""
    return frame[:offset] + bytes(data) + frame[offset + len(data):]


def frame_beats(frame, user=0):
    """Beats of a frame. Lanes past its end carry junk, as a MAC may leave them."""
    junk = random.Random(len(frame))
    beats = []
    for start in range(0, len(frame), BEAT_BYTES):
        chunk = frame[start:start + BEAT_BYTES]
        last = start + BEAT_BYTES >= len(frame)
        lanes = chunk + bytes(junk.getrandbits(8) for _ in range(BEAT_BYTES - len(chunk)))
        beats.append((int.from_bytes(lanes, "little"), (1 << len(chunk)) - 1, int(last),
                       user if last else 0))
    return beats


# -----------------------------------------------------------------------------
# Parser rules, written from the specification
# -----------------------------------------------------------------------------

def ones_sum(data):
    total = 0
    for index in range(0, len(data), 2):
        total += data[index] << 8 | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def l2_length(frame):
    return 18 if frame[12:14] == b"\x81\x00" else 14


def header_reason(frame, mac_error=False):
    """Drop reason of a frame from its bytes, or None when it is good so far.

    Bytes past the end of the frame read as zero.
    """
    if mac_error:
        return "MAC_ERROR"
    size = len(frame)
    padded = frame + bytes(BEAT_BYTES)
    l2 = l2_length(padded)
    if padded[l2 - 2:l2] != b"\x08\x00":
        return "NOT_IPV4"
    ip = padded[l2:]
    if ip[0] >> 4 != 4:
        return "NOT_IPV4"
    if ip[0] & 0xF != 5:
        return "OPTIONS"
    if (ip[6] << 8 | ip[7]) & 0x3FFF:
        return "FRAGMENT"
    if ip[9] != 17:
        return "NOT_UDP"
    if ones_sum(ip[:20]) != 0xFFFF:
        return "CHECKSUM"
    total = ip[2] << 8 | ip[3]
    if total < MIN_DGRAM or total > MAX_DGRAM:
        return "LENGTH"
    if size != max(l2 + total, MIN_FRAME):
        return "LENGTH"
    if (ip[24] << 8 | ip[25]) != total - 20:
        return "LENGTH"
    if ip[28] >> 6 != 2:
        return "NOT_RTP"
    return None


def datagram_of(frame):
    l2 = l2_length(frame)
    total = frame[l2 + 2] << 8 | frame[l2 + 3]
    return frame[l2:l2 + total]


def descriptor_fields(frame):
    dgram = datagram_of(frame)
    return {
        "dst_ip": int.from_bytes(dgram[16:20], "big"),
        "dst_port": int.from_bytes(dgram[22:24], "big"),
        "seq": int.from_bytes(dgram[30:32], "big"),
        "timestamp": int.from_bytes(dgram[32:36], "big"),
        "ssrc": int.from_bytes(dgram[36:40], "big"),
        "length": len(dgram),
    }


def beats_of(length):
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


def random_payload(rng, size):
    return bytes(rng.getrandbits(8) for _ in range(size))


def seeded(name):
    return random.Random(f"ingress-{name}")
