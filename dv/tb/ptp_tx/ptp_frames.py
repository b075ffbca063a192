# =============================================================================
# ptp_frames.py : PTP and other frames built with scapy
# =============================================================================

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

from ptp_port_ref import (EVENT_TYPES, MSG_ANNOUNCE, MSG_DELAY_REQ, MSG_DELAY_RESP,
                          MSG_FOLLOW_UP, MSG_MANAGEMENT, MSG_PDELAY_REQ, MSG_PDELAY_RESP,
                          MSG_PDELAY_RESP_FOLLOW_UP, MSG_SIGNALING, MSG_SYNC)

ALL_TYPES = (MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_FOLLOW_UP,
             MSG_DELAY_RESP, MSG_PDELAY_RESP_FOLLOW_UP, MSG_ANNOUNCE, MSG_SIGNALING,
             MSG_MANAGEMENT)

# messageLength of each type (IEEE 1588-2019, Section 13)
MESSAGE_LENGTH = {MSG_SYNC: 44, MSG_DELAY_REQ: 44, MSG_PDELAY_REQ: 54, MSG_PDELAY_RESP: 54,
                  MSG_FOLLOW_UP: 44, MSG_DELAY_RESP: 54, MSG_PDELAY_RESP_FOLLOW_UP: 54,
                  MSG_ANNOUNCE: 64, MSG_SIGNALING: 44, MSG_MANAGEMENT: 48}

CONTROL = {MSG_SYNC: 0, MSG_DELAY_REQ: 1, MSG_FOLLOW_UP: 2, MSG_DELAY_RESP: 3,
           MSG_MANAGEMENT: 4}

PTP_MAC = "01:1b:19:00:00:00"
PTP_IP_MAC = "01:00:5e:00:01:81"
PTP_IP = "224.0.1.129"
MIN_FRAME = 60


def ptp_message(msg_type, seq_id=0, domain=0, two_step=False, correction=0,
                clock_id=0x0011_22FF_FE33_4455, port_number=1, body_sec=0, body_ns=0,
                requesting=0, version=2, minor_version=1, transport_specific=0, length=None,
                size=None, filler=0):
    """A PTP message: the common header, the body timestamp and, where the type
    has one, the requestingPortIdentity. length sets messageLength and size
    the number of bytes actually built."""
    standard = MESSAGE_LENGTH[msg_type]
    length = standard if length is None else length
    flags0 = (int(two_step) << 1) | (filler & 0xFD)
    header = bytes([(transport_specific << 4) | msg_type, (minor_version << 4) | version])
    header += length.to_bytes(2, "big") + bytes([domain, 0, flags0, 0])
    header += (correction & ((1 << 64) - 1)).to_bytes(8, "big") + bytes(4)
    header += clock_id.to_bytes(8, "big") + port_number.to_bytes(2, "big")
    header += seq_id.to_bytes(2, "big") + bytes([CONTROL.get(msg_type, 5), 0x7F])
    body = body_sec.to_bytes(6, "big") + body_ns.to_bytes(4, "big")
    if msg_type in (MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_DELAY_RESP, MSG_PDELAY_RESP_FOLLOW_UP):
        body += requesting.to_bytes(10, "big")
    message = (header + body).ljust(standard, b"\x00")
    size = standard if size is None else size
    return message[:size].ljust(size, b"\x00")


def pad(frame):
    return frame.ljust(MIN_FRAME, b"\x00")


def ptp_frame(message, transport="udp", vlan=None, dport=None, ip_fields=None, udp_fields=None,
              src_mac="02:00:00:00:00:01"):
    """message over Ethernet or UDP/IPv4, behind one 802.1Q tag if vlan is set."""
    msg_type = message[0] & 0xF
    if transport == "ethernet":
        l2 = Ether(dst=PTP_MAC, src=src_mac)
        if vlan is not None:
            l2 = l2 / Dot1Q(vlan=vlan, prio=7, type=0x88F7)
        else:
            l2.type = 0x88F7
        return pad(bytes(l2 / Raw(message)))
    if dport is None:
        dport = 319 if msg_type in EVENT_TYPES else 320
    l2 = Ether(dst=PTP_IP_MAC, src=src_mac)
    if vlan is not None:
        l2 = l2 / Dot1Q(vlan=vlan, prio=7)
    ip = IP(src="10.0.0.1", dst=PTP_IP, ttl=1, **(ip_fields or {}))
    udp = UDP(sport=319, dport=dport, **(udp_fields or {}))
    return pad(bytes(l2 / ip / udp / Raw(message)))


def other_frames(rng):
    """Frames that are not PTP at all."""
    payload = bytes(rng.randrange(256) for _ in range(rng.randrange(20, 300)))
    return [
        pad(bytes(Ether(dst="02:00:00:00:00:02") / IP(dst="10.0.0.2") / UDP(dport=5004) / Raw(payload))),
        pad(bytes(Ether(dst="02:00:00:00:00:02") / Dot1Q(vlan=3) / IP(dst="10.0.0.2")
                  / TCP(dport=319) / Raw(payload[:40]))),
        pad(bytes(Ether(dst="ff:ff:ff:ff:ff:ff") / ARP(pdst="10.0.0.9"))),
        pad(bytes(Ether(dst="33:33:00:00:01:81") / IPv6(dst="ff0e::181") / UDP(dport=319)
                  / Raw(ptp_message(MSG_SYNC))))
    ]


def with_ip_header(frame, vlan, **changes):
    """The frame with IPv4 header bytes changed, checksum recomputed unless
    given."""
    l2 = 18 if vlan else 14
    out = bytearray(frame)
    for offset, value in changes.get("bytes", {}).items():
        out[l2 + offset] = value
    out[l2 + 10:l2 + 12] = b"\x00\x00"
    if "checksum" in changes:
        out[l2 + 10:l2 + 12] = changes["checksum"].to_bytes(2, "big")
    else:
        total = sum(int.from_bytes(out[l2 + 2 * k:l2 + 2 * k + 2], "big") for k in range(10))
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        out[l2 + 10:l2 + 12] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(out)


def random_ptp(rng, msg_type=None, transport=None, vlan=None, two_step=None):
    msg_type = rng.choice(ALL_TYPES) if msg_type is None else msg_type
    transport = rng.choice(("udp", "ethernet")) if transport is None else transport
    vlan = rng.choice((None, rng.randrange(1, 4095))) if vlan is None else vlan
    two_step = rng.random() < 0.5 if two_step is None else two_step
    message = ptp_message(msg_type, seq_id=rng.randrange(1 << 16), domain=rng.randrange(256),
                          two_step=two_step, correction=rng.randrange(-(1 << 40), 1 << 40),
                          clock_id=rng.getrandbits(64), port_number=rng.randrange(1 << 16),
                          body_sec=rng.getrandbits(48), body_ns=rng.randrange(10**9),
                          requesting=rng.getrandbits(80), filler=rng.getrandbits(8))
    return ptp_frame(message, transport, vlan or None)
