# =============================================================================
# test_parser_egress.py : receive checks, rewrite and checksums
# =============================================================================

import pytest
from conftest import rtp_frame
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from sps_model.counters import Rx
from sps_model.egress import rewrite, udp_checksum_full
from sps_model.params import FlowParams
from sps_model.parser import parse_frame


def test_good_frame_descriptor():
    frame = rtp_frame(dst_ip="239.2.3.4", dst_port=6000, seq=77, timestamp=99, ssrc=0xABCD)
    descriptor, reason = parse_frame(frame, leg=1, arrival=5)
    assert reason is None
    assert descriptor.dst_ip == 0xEF020304 and descriptor.dst_port == 6000
    assert (descriptor.seq, descriptor.timestamp, descriptor.ssrc) == (77, 99, 0xABCD)
    assert descriptor.length == len(frame) - 14


def test_vlan_frame_is_accepted():
    descriptor, reason = parse_frame(rtp_frame(vlan=12), 0, 0)
    assert reason is None and descriptor.length == len(rtp_frame(vlan=12)) - 18


def mutate(frame, offset, value):
    data = bytearray(frame)
    data[offset] = value
    return bytes(data)


def rebuild(**fields):
    return rtp_frame(**fields)


@pytest.mark.parametrize("frame, reason", [
    (mutate(rtp_frame(), 12, 0x86), Rx.NOT_IPV4),
    (bytes(Ether() / IP(dst="239.1.1.1", options=b"\x01\x01\x01\x01") / UDP() / (b"\x80" + bytes(40))),
     Rx.OPTIONS),
    (rtp_frame(flags="MF"), Rx.FRAGMENT),
    (bytes(Ether() / IP(dst="239.1.1.1", proto=6) / bytes(60)), Rx.NOT_UDP),
    (mutate(rtp_frame(), 24, 0x00), Rx.CHECKSUM),
    (rtp_frame()[:-1], Rx.LENGTH),
    (mutate(rtp_frame(), 42, 0x40), Rx.NOT_RTP),
])
def test_drop_reasons(frame, reason):
    assert parse_frame(frame)[1] == reason


def test_mac_error_wins():
    assert parse_frame(rtp_frame(), mac_error=True)[1] == Rx.MAC_ERROR


def test_minimum_frame_padding_is_allowed():
    frame = rtp_frame(payload=0)
    assert len(frame) == 54
    padded = frame + bytes(6)
    assert parse_frame(padded)[1] is None
    assert parse_frame(rtp_frame(payload=10) + bytes(2))[1] == Rx.LENGTH


PARAMS = FlowParams(dst_mac=0x01005E7F0001, src_mac=0x020000000042, src_ip=0x0A000001,
                    dst_ip=0xEF7F0001, src_port=7000, dst_port=8000, ssrc=0xCAFEF00D, dscp=46)


@pytest.mark.parametrize("vlan", [0, 1])
@pytest.mark.parametrize("payload", [0, 1, 70, 1400])
def test_rewrite_matches_a_fresh_build(vlan, payload):
    params = PARAMS.copy(vlan_en=vlan, vlan_pcp=5, vlan_vid=100)
    datagram = rtp_frame(payload=payload, tos=0x03)[14:]
    frame = rewrite(datagram, params)
    packet = Ether(frame)
    if vlan:
        assert packet[Dot1Q].prio == 5 and packet[Dot1Q].vlan == 100
    ip = packet[IP]
    assert ip.src == "10.0.0.1" and ip.dst == "239.127.0.1"
    assert ip.tos == (46 << 2) | 3
    assert packet[UDP].sport == 7000 and packet[UDP].dport == 8000
    reference = ip.copy()
    del reference.chksum
    del reference[UDP].chksum
    reference = IP(bytes(reference))
    assert ip.chksum == reference.chksum
    assert packet[UDP].chksum == reference[UDP].chksum
    assert packet[UDP].chksum == udp_checksum_full(bytes(ip))


def test_zero_udp_checksum_stays_zero():
    datagram = bytearray(rtp_frame()[14:])
    datagram[26:28] = b"\x00\x00"
    frame = rewrite(bytes(datagram), PARAMS)
    assert frame[14 + 26:14 + 28] == b"\x00\x00"
