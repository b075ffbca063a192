# =============================================================================
# conftest.py : import path and frame builders of the model tests
# =============================================================================

import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[1]
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from scapy.layers.inet import IP, UDP  # noqa: E402
from scapy.layers.l2 import Dot1Q, Ether  # noqa: E402
from scapy.layers.rtp import RTP  # noqa: E402


def rtp_frame(dst_ip="239.1.1.1", dst_port=5004, seq=0, timestamp=0, ssrc=0x1234, payload=70,
              vlan=None, src_ip="10.0.0.1", src_port=4000, **ip_fields):
    ether = Ether(dst="01:00:5e:01:01:01", src="02:00:00:00:00:01")
    if vlan is not None:
        ether = ether / Dot1Q(vlan=vlan)
    packet = (ether / IP(src=src_ip, dst=dst_ip, **ip_fields) / UDP(sport=src_port, dport=dst_port)
              / RTP(sequence=seq, timestamp=timestamp, sourcesync=ssrc, payload_type=96)
              / bytes(payload))
    return bytes(packet)
