# =============================================================================
# test_ptp_parser.py : PTP recognition, checks and fields
# =============================================================================

import pytest

from sps_ptp_model import frames as f
from sps_ptp_model import parser as p


@pytest.mark.parametrize("transport", [p.UDP_IPV4, p.ETHERNET])
@pytest.mark.parametrize("vlan", [None, 100])
@pytest.mark.parametrize("msg_type", f.ALL_TYPES)
def test_every_message_is_accepted_with_its_fields(transport, vlan, msg_type):
    data = f.ptp_frame(msg_type, transport, vlan, seq_id=0x1234, domain=7, correction=-5,
                       clock_identity=0x0102030405060708, port_number=9, body_sec=0xABCDEF012345,
                       body_ns=999_999_999, requesting=0x1122334455667788_99AA, two_step=True)
    message, reason = p.classify_rx(data, False, True, True)
    assert reason is None
    assert message.transport == transport and message.vlan == (vlan is not None)
    assert message.m == (18 if vlan else 14) + (28 if transport == p.UDP_IPV4 else 0)
    assert (message.msg_type, message.seq_id, message.domain) == (msg_type, 0x1234, 7)
    assert message.correction == -5 and message.two_step
    assert message.source_port == 0x0102030405060708 << 16 | 9
    assert (message.body_sec, message.body_ns) == (0xABCDEF012345, 999_999_999)
    if f.MESSAGE_LENGTH[msg_type] >= 54 and msg_type != p.MANAGEMENT:
        assert message.requesting_port == 0x1122334455667788_99AA
    assert message.event == (msg_type < 4)


def test_other_frames_are_not_ptp():
    for data in (f.udp_frame(), f.udp_frame(vlan=3), f.arp_frame(), f.ipv6_ptp_frame(), f.filler(64),
                 f.ptp_frame(p.SYNC)[:20]):
        assert p.classify_rx(data, True, True, True) == (None, None)


def test_ip_version_other_than_four_is_not_ptp():
    assert p.locate(f.frame(f.message(p.SYNC), ip_version=6)) is None


def header_variant(change):
    data = bytearray(f.ptp_frame(p.SYNC))
    change(data)
    return f.ip_checksum_fixed(bytes(data))


@pytest.mark.parametrize("name, data, reason", [
    ("mac error first", f.ptp_frame(p.SYNC, version=1)[:50], p.MAC_ERROR),
    ("ihl", header_variant(lambda d: d.__setitem__(14, 0x46)), p.BAD_HEADER),
    ("more fragments", f.frame(f.message(p.SYNC), flags=1), p.BAD_HEADER),
    ("fragment offset", f.frame(f.message(p.SYNC), frag=3), p.BAD_HEADER),
    ("checksum", f.with_bytes(f.ptp_frame(p.SYNC), 24, b"\x12\x34"), p.BAD_HEADER),
    ("truncated", f.ptp_frame(p.SYNC)[:85], p.SHORT),
    ("message length small", f.ptp_frame(p.DELAY_RESP, length=44), p.SHORT),
    ("udp length small", f.with_bytes(f.ptp_frame(p.SYNC), 38, (51).to_bytes(2, "big")), p.SHORT),
    ("ethernet truncated", f.ptp_frame(p.SYNC, p.ETHERNET)[:57], p.SHORT),
    ("version", f.ptp_frame(p.SYNC, version=1), p.BAD_VERSION),
    ("short before version", f.ptp_frame(p.SYNC, version=1)[:80], p.SHORT),
])
def test_ignore_reasons_in_order(name, data, reason):
    mac_error = name == "mac error first"
    assert p.classify_rx(data, mac_error, True, True)[1] == reason


def test_transport_checked_before_header():
    data = f.frame(f.message(p.SYNC), flags=1)
    assert p.classify_rx(data, False, True, False)[1] == p.TRANSPORT_OFF
    assert p.classify_rx(f.ptp_frame(p.SYNC, p.ETHERNET), False, False, True)[1] == p.TRANSPORT_OFF


def test_minimum_lengths():
    assert p.minimum_length(p.FOLLOW_UP) == 44 and p.minimum_length(p.PDELAY_RESP_FOLLOW_UP) == 54
    assert p.minimum_length(p.ANNOUNCE) == 34 and p.minimum_length(0x5) == 34
    assert p.classify_rx(f.ptp_frame(p.ANNOUNCE, length=34), False, True, True)[1] is None


def test_padding_beyond_lengths_is_accepted():
    data = f.ptp_frame(p.SYNC, pad_to=200)
    assert p.classify_rx(data, False, True, True)[1] is None


def test_transmit_rules_skip_checksum_and_lengths():
    bad_sum = f.with_bytes(f.ptp_frame(p.SYNC), 24, b"\x12\x34")
    assert p.classify_tx(bad_sum, True, True) is not None
    assert p.classify_tx(f.ptp_frame(p.SYNC)[:60], True, True) is not None
    assert p.classify_tx(f.frame(f.message(p.SYNC), flags=1), True, True) is None
    assert p.classify_tx(f.ptp_frame(p.SYNC, version=3), True, True) is None
    assert p.classify_tx(f.ptp_frame(p.SYNC, p.ETHERNET), False, True) is None
