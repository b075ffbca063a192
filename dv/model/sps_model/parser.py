# =============================================================================
# parser.py : receive frame checks and descriptors
# =============================================================================

from dataclasses import dataclass

from .counters import Rx
from .params import MAX_DGRAM, MIN_DGRAM

MIN_FRAME = 60


@dataclass
class Descriptor:
    leg: int
    dst_ip: int
    dst_port: int
    seq: int
    timestamp: int
    ssrc: int
    length: int
    arrival: int
    datagram: bytes = b""
    tag: object = None

    @property
    def key(self):
        return lookup_key(self.leg, self.dst_ip, self.dst_port)


def lookup_key(leg, dst_ip, dst_port):
    return (leg & 1) << 48 | (dst_ip & 0xFFFFFFFF) << 16 | (dst_port & 0xFFFF)


def ip_checksum(header):
    total = 0
    for index in range(0, len(header), 2):
        total += header[index] << 8 | header[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def parse_frame(frame, leg=0, arrival=0, mac_error=False):
    """Return (Descriptor, None) for a good frame or (None, Rx reason)."""
    frame = bytes(frame)
    if mac_error:
        return None, Rx.MAC_ERROR

    # Bytes past the end of a short frame read as zero
    size = len(frame)
    data = frame + bytes(max(0, 64 - size))
    ethertype = data[12] << 8 | data[13]
    l2_length = 14
    if ethertype == 0x8100:
        ethertype = data[16] << 8 | data[17]
        l2_length = 18
    ip = data[l2_length:]
    if ethertype != 0x0800 or ip[0] >> 4 != 4:
        return None, Rx.NOT_IPV4
    if ip[0] & 0xF != 5:
        return None, Rx.OPTIONS
    if (ip[6] << 8 | ip[7]) & 0x3FFF:
        return None, Rx.FRAGMENT
    if ip[9] != 17:
        return None, Rx.NOT_UDP
    if ip_checksum(ip[:20]) != 0xFFFF:
        return None, Rx.CHECKSUM
    total_length = ip[2] << 8 | ip[3]
    udp_length = ip[24] << 8 | ip[25]
    if (total_length < MIN_DGRAM or total_length > MAX_DGRAM
            or size != max(l2_length + total_length, MIN_FRAME)
            or udp_length != total_length - 20):
        return None, Rx.LENGTH
    if ip[28] >> 6 != 2:
        return None, Rx.NOT_RTP

    descriptor = Descriptor(
        leg=leg,
        dst_ip=int.from_bytes(ip[16:20], "big"),
        dst_port=ip[22] << 8 | ip[23],
        seq=ip[30] << 8 | ip[31],
        timestamp=int.from_bytes(ip[32:36], "big"),
        ssrc=int.from_bytes(ip[36:40], "big"),
        length=total_length,
        arrival=arrival,
        datagram=bytes(ip[:total_length]),
    )
    return descriptor, None
