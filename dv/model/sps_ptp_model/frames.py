# =============================================================================
# frames.py : PTP and other frames built with scapy
# =============================================================================

from scapy.contrib.ptp_v2 import PTP
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

from . import parser as ptp

MESSAGE_LENGTH = {
    ptp.SYNC: 44, ptp.DELAY_REQ: 44, ptp.PDELAY_REQ: 54, ptp.PDELAY_RESP: 54,
    ptp.FOLLOW_UP: 44, ptp.DELAY_RESP: 54, ptp.PDELAY_RESP_FOLLOW_UP: 54, ptp.ANNOUNCE: 64,
    ptp.SIGNALING: 44, ptp.MANAGEMENT: 54,
}
ALL_TYPES = tuple(MESSAGE_LENGTH)
EVENT_TYPES = (ptp.SYNC, ptp.DELAY_REQ, ptp.PDELAY_REQ, ptp.PDELAY_RESP)

PTP_MAC = "01:1b:19:00:00:00"
PTP_IP = "224.0.1.129"
SOURCE_MAC = "02:00:00:00:01:00"
SOURCE_IP = "10.0.0.1"


def message(msg_type, seq_id=0, domain=0, two_step=False, correction=0, clock_identity=0x0011_22FF_FE33_4455,
            port_number=1, body_sec=0, body_ns=0, requesting=0, length=None, version=2, padding=0):
    """PTP message bytes: header, body timestamp and, for 54-byte types, a port identity."""
    header = PTP(messageType=msg_type, version=version, domainNumber=domain,
                 flags=0x0200 if two_step else 0, correctionField=correction & ((1 << 64) - 1),
                 clockIdentity=clock_identity, portNumber=port_number, sequenceId=seq_id,
                 messageLength=0)
    data = bytearray(bytes(header)[:34])
    data += (body_sec & ((1 << 48) - 1)).to_bytes(6, "big") + (body_ns & 0xFFFF_FFFF).to_bytes(4, "big")
    size = MESSAGE_LENGTH.get(msg_type, 44)
    if msg_type == ptp.MANAGEMENT:
        # Hops and a GET action, then a NULL_PTP_MANAGEMENT TLV
        data += bytes(4) + bytes.fromhex("000100022000")
    elif size >= 54:
        data += (requesting & ((1 << 80) - 1)).to_bytes(10, "big")
    data += bytes(max(0, size - len(data))) + bytes(padding)
    data[2:4] = (len(data) if length is None else length).to_bytes(2, "big")
    return bytes(data)


def frame(payload, transport=ptp.UDP_IPV4, vlan=None, udp_port=None, msg_type=None, pad_to=0,
          ip_options=None, flags=0, frag=0, udp_checksum=None, ip_version=4):
    """An Ethernet frame that carries payload over UDP/IPv4 or directly.

    The UDP port is 319 for event messages and 320 for the others unless
    udp_port is given. The frame is padded with zeros to pad_to bytes.
    """
    kind = payload[0] & 0xF if msg_type is None else msg_type
    ether = Ether(dst=PTP_MAC, src=SOURCE_MAC)
    if vlan is not None:
        ether = ether / Dot1Q(vlan=vlan, prio=4)
    if transport == ptp.ETHERNET:
        packet = ether / Raw(payload)
        if vlan is None:
            packet[Ether].type = ptp.ETHERTYPE_PTP
        else:
            packet[Dot1Q].type = ptp.ETHERTYPE_PTP
    else:
        port = udp_port if udp_port is not None else (319 if kind in EVENT_TYPES else 320)
        ip = IP(src=SOURCE_IP, dst=PTP_IP, ttl=1, flags=flags, frag=frag)
        if ip_options is not None:
            ip.options = ip_options
        udp = UDP(sport=port, dport=port)
        if udp_checksum is not None:
            udp.chksum = udp_checksum
        packet = ether / ip / udp / Raw(payload)
        if ip_version != 4:
            data = bytearray(bytes(packet))
            offset = 18 if vlan is not None else 14
            data[offset] = ip_version << 4 | data[offset] & 0xF
            return bytes(data) + bytes(max(0, pad_to - len(data)))
    data = bytes(packet)
    return data + bytes(max(0, pad_to - len(data)))


def ptp_frame(msg_type, transport=ptp.UDP_IPV4, vlan=None, pad_to=0, **fields):
    return frame(message(msg_type, **fields), transport, vlan, pad_to=pad_to)


def with_bytes(data, offset, values):
    """Frame with bytes replaced at offset."""
    out = bytearray(data)
    out[offset:offset + len(values)] = values
    return bytes(out)


def ip_checksum_fixed(data, h=14):
    """Frame with its IPv4 header checksum recomputed."""
    out = bytearray(data)
    out[h + 10:h + 12] = b"\x00\x00"
    total = ptp.ones_sum(bytes(out[h:h + 20]))
    out[h + 10:h + 12] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(out)


# =============================================================================
# Other traffic
# =============================================================================

def udp_frame(port=5004, size=100, vlan=None):
    ether = Ether(dst="01:00:5e:00:00:01", src=SOURCE_MAC)
    if vlan is not None:
        ether = ether / Dot1Q(vlan=vlan)
    packet = ether / IP(src=SOURCE_IP, dst="239.0.0.1") / UDP(sport=port, dport=port)
    data = bytes(packet)
    return data + bytes(max(0, size - len(data)))


def arp_frame():
    return bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=SOURCE_MAC) / ARP(psrc=SOURCE_IP, pdst="10.0.0.2"))


def ipv6_ptp_frame():
    packet = (Ether(dst="33:33:00:00:01:81", src=SOURCE_MAC) / IPv6(dst="ff0e::181")
              / UDP(sport=319, dport=319) / Raw(message(ptp.SYNC)))
    return bytes(packet)


def filler(size, seed=0):
    """A frame of size bytes that is not PTP (EtherType 0x88B5, local experimental)."""
    body = bytes((seed + index) & 0xFF for index in range(max(0, size - 14)))
    return bytes.fromhex("ffffffffffff020000000100") + b"\x88\xb5" + body
