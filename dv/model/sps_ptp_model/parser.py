# =============================================================================
# parser.py : PTP frame recognition, checks and message fields
# =============================================================================

from dataclasses import dataclass

ETHERTYPE_PTP = 0x88F7
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
UDP_PORT_EVENT = 319
UDP_PORT_GENERAL = 320
PTP_VERSION = 2

ETHERNET = "ethernet"
UDP_IPV4 = "udp"

# Message types
SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
PDELAY_RESP_FOLLOW_UP = 0xA
ANNOUNCE = 0xB
SIGNALING = 0xC
MANAGEMENT = 0xD

# Ignore reasons, in the order they are tested
MAC_ERROR = "mac_error"
TRANSPORT_OFF = "transport_off"
BAD_HEADER = "bad_header"
SHORT = "short_frame"
BAD_VERSION = "bad_version"

# Offsets in the PTP message
BODY_TIMESTAMP = 34
REQUESTING_PORT = 44
FIELD_BYTES = 54

IPV4_HEADER = 20
UDP_HEADER = 8
UDP_CHECKSUM = IPV4_HEADER + 6


def minimum_length(msg_type):
    """Smallest messageLength of a message type."""
    if msg_type in (SYNC, DELAY_REQ, FOLLOW_UP):
        return 44
    if msg_type in (DELAY_RESP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP):
        return 54
    return 34


@dataclass
class PtpFrame:
    """Where the PTP message of a frame lies and the fields the core uses."""

    transport: str
    h: int
    m: int
    msg_type: int = 0
    version: int = 0
    length: int = 0
    domain: int = 0
    flags: int = 0
    correction: int = 0
    source_port: int = 0
    seq_id: int = 0
    body_sec: int = 0
    body_ns: int = 0
    requesting_port: int = 0

    @property
    def two_step(self):
        return bool(self.flags >> 9 & 1)

    @property
    def event(self):
        return self.msg_type < 4

    @property
    def vlan(self):
        return self.h == 18

    @property
    def origin_offset(self):
        return self.m + BODY_TIMESTAMP

    @property
    def udp_checksum_offset(self):
        return self.h + UDP_CHECKSUM


def be(data, start, size):
    return int.from_bytes(data[start:start + size], "big")


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def padded(frame, size):
    """Frame bytes with bytes beyond its end read as zero."""
    data = bytes(frame)
    return data + bytes(max(0, size - len(data)))


def ones_sum(words):
    total = 0
    for index in range(0, len(words), 2):
        total += words[index] << 8 | words[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


# =============================================================================
# Recognition
# =============================================================================

def locate(frame):
    """PtpFrame with its fields for a frame that is PTP, else None."""
    data = padded(frame, 128)
    h = 18 if be(data, 12, 2) == ETHERTYPE_VLAN else 14
    ethertype = be(data, h - 2, 2)
    if ethertype == ETHERTYPE_PTP:
        ptp = PtpFrame(ETHERNET, h, h)
    elif (ethertype == ETHERTYPE_IPV4 and data[h] >> 4 == 4 and data[h + 9] == 17
          and be(data, h + 22, 2) in (UDP_PORT_EVENT, UDP_PORT_GENERAL)):
        ptp = PtpFrame(UDP_IPV4, h, h + IPV4_HEADER + UDP_HEADER)
    else:
        return None
    return fill_fields(ptp, data)


def fill_fields(ptp, data):
    body = padded(data[ptp.m:ptp.m + FIELD_BYTES], FIELD_BYTES)
    ptp.msg_type = body[0] & 0xF
    ptp.version = body[1] & 0xF
    ptp.length = be(body, 2, 2)
    ptp.domain = body[4]
    ptp.flags = be(body, 6, 2)
    ptp.correction = signed(be(body, 8, 8), 64)
    ptp.source_port = be(body, 20, 10)
    ptp.seq_id = be(body, 30, 2)
    ptp.body_sec = be(body, BODY_TIMESTAMP, 6)
    ptp.body_ns = be(body, BODY_TIMESTAMP + 6, 4)
    ptp.requesting_port = be(body, REQUESTING_PORT, 10)
    return ptp


def transport_enabled(ptp, ethernet, udp_ipv4):
    return ethernet if ptp.transport == ETHERNET else udp_ipv4


def header_bad(ptp, data, check_sum=True):
    """IPv4 header rejection (row 3): IHL, MF, fragment offset, checksum."""
    if ptp.transport != UDP_IPV4:
        return False
    header = padded(data, ptp.h + IPV4_HEADER)[ptp.h:ptp.h + IPV4_HEADER]
    if header[0] & 0xF != 5 or be(header, 6, 2) & 0x3FFF:
        return True
    return check_sum and ones_sum(header) != 0xFFFF


def short(ptp, data):
    """Length rejection (row 4)."""
    size = len(data)
    if ptp.length < minimum_length(ptp.msg_type):
        return True
    if ptp.transport == ETHERNET:
        return size < ptp.h + ptp.length
    data = padded(data, ptp.m)
    total = be(data, ptp.h + 2, 2)
    udp = be(data, ptp.h + IPV4_HEADER + 4, 2)
    return size < ptp.h + total or total < IPV4_HEADER + udp or udp < UDP_HEADER + ptp.length


# =============================================================================
# Receive and transmit rules
# =============================================================================

def classify_rx(frame, mac_error, ethernet, udp_ipv4):
    """(PtpFrame or None, reason or None) of a received frame.

    (None, None) is not PTP. A reason marks a PTP frame that is ignored.
    """
    data = bytes(frame)
    ptp = locate(data)
    if ptp is None:
        return None, None
    if mac_error:
        return ptp, MAC_ERROR
    if not transport_enabled(ptp, ethernet, udp_ipv4):
        return ptp, TRANSPORT_OFF
    if header_bad(ptp, data):
        return ptp, BAD_HEADER
    if short(ptp, data):
        return ptp, SHORT
    if ptp.version != PTP_VERSION:
        return ptp, BAD_VERSION
    return ptp, None


def classify_tx(frame, ethernet, udp_ipv4):
    """PtpFrame of a transmitted frame that is accepted apart from its error flag."""
    data = bytes(frame)
    ptp = locate(data)
    if ptp is None or not transport_enabled(ptp, ethernet, udp_ipv4):
        return None
    if header_bad(ptp, data, check_sum=False) or ptp.version != PTP_VERSION:
        return None
    return ptp
