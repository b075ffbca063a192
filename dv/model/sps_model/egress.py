# =============================================================================
# egress.py : header rewrite and checksums of a departing packet
# =============================================================================

from .parser import ip_checksum


def ones_add(a, b):
    total = a + b
    return (total & 0xFFFF) + (total >> 16)


def words(data):
    return [data[index] << 8 | data[index + 1] for index in range(0, len(data), 2)]


def udp_checksum_update(checksum, old_words, new_words):
    """Incremental update HC' = ~(~HC + ~m + m') over the changed words."""
    if checksum == 0:
        return 0
    total = ~checksum & 0xFFFF
    for old, new in zip(old_words, new_words):
        total = ones_add(total, ~old & 0xFFFF)
        total = ones_add(total, new)
    result = ~total & 0xFFFF
    return 0xFFFF if result == 0 else result


def l2_header(params):
    header = params.dst_mac.to_bytes(6, "big") + params.src_mac.to_bytes(6, "big")
    if params.vlan_en:
        tci = (params.vlan_pcp & 7) << 13 | (params.vlan_vid & 0xFFF)
        header += b"\x81\x00" + tci.to_bytes(2, "big")
    return header + b"\x08\x00"


def rewrite(datagram, params):
    """Frame sent on the transmit port for a stored datagram."""
    ip = bytearray(datagram)

    # Changed UDP checksum inputs, before and after
    old = words(ip[12:20]) + words(ip[20:24]) + words(ip[36:40])
    ip[12:16] = params.src_ip.to_bytes(4, "big")
    ip[16:20] = params.dst_ip.to_bytes(4, "big")
    ip[20:22] = params.src_port.to_bytes(2, "big")
    ip[22:24] = params.dst_port.to_bytes(2, "big")
    ip[36:40] = params.ssrc.to_bytes(4, "big")
    new = words(ip[12:20]) + words(ip[20:24]) + words(ip[36:40])

    # IPv4 header
    ip[1] = (params.dscp & 0x3F) << 2 | (ip[1] & 0x3)
    ip[10:12] = b"\x00\x00"
    ip[10:12] = (~ip_checksum(ip[:20]) & 0xFFFF).to_bytes(2, "big")

    # UDP checksum
    checksum = ip[26] << 8 | ip[27]
    ip[26:28] = udp_checksum_update(checksum, old, new).to_bytes(2, "big")

    return l2_header(params) + bytes(ip)


def udp_checksum_full(datagram):
    """Checksum of a datagram computed from scratch, 0 sent as 0xFFFF."""
    ip = bytes(datagram)
    udp = bytearray(ip[20:])
    udp[6:8] = b"\x00\x00"
    pseudo = ip[12:20] + b"\x00\x11" + len(udp).to_bytes(2, "big")
    data = pseudo + bytes(udp)
    if len(data) % 2:
        data += b"\x00"
    total = 0
    for word in words(data):
        total = ones_add(total, word)
    result = ~total & 0xFFFF
    return 0xFFFF if result == 0 else result
