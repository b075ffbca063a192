# =============================================================================
# ptp_traffic.py : frame mixes, captures and their decoding
# =============================================================================

import random
import subprocess

from scapy.layers.l2 import Ether
from scapy.utils import wrpcap

import ptp_env as tb  # noqa: F401  (puts the model on the path)

from sps_ptp_model import frames as f
from sps_ptp_model import parser as p

FIELDS = ["frame.number", "eth.type", "vlan.id", "ip.checksum.status", "udp.checksum",
          "udp.checksum.status", "ptp.v2.messagetype", "ptp.v2.versionptp", "ptp.v2.sequenceid",
          "ptp.v2.domainnumber", "ptp.v2.flags.twostep", "ptp.v2.sdr.origintimestamp.seconds",
          "ptp.v2.sdr.origintimestamp.nanoseconds", "_ws.malformed"]


# =============================================================================
# Frame mixes
# =============================================================================

class Mix:
    """Frames of every kind on fixed seeds: PTP of every type and transport,
    with and without a tag, other traffic, and frames that the taps ignore."""

    def __init__(self, seed, one_step_share=0.3):
        self.random = random.Random(seed)
        self.seq = 0
        self.one_step_share = one_step_share

    def next_seq(self):
        self.seq = (self.seq + 1) & 0xFFFF
        return self.seq

    def ptp(self, msg_type=None, transport=None, vlan=None, pad_to=None, **fields):
        rand = self.random
        msg_type = rand.choice(f.ALL_TYPES) if msg_type is None else msg_type
        transport = rand.choice([p.UDP_IPV4, p.ETHERNET]) if transport is None else transport
        if vlan is None:
            vlan = rand.choice([None, None, rand.randrange(1, 4095)])
        elif vlan is False:
            vlan = None
        fields.setdefault("seq_id", self.next_seq())
        fields.setdefault("domain", rand.choice([0, 0, 0, 24, 127]))
        fields.setdefault("two_step", rand.random() >= self.one_step_share)
        fields.setdefault("correction", rand.choice([0, rand.getrandbits(40), -rand.getrandbits(30)]))
        fields.setdefault("clock_identity", rand.getrandbits(64))
        fields.setdefault("port_number", rand.randrange(1, 5))
        fields.setdefault("body_sec", rand.getrandbits(48))
        fields.setdefault("body_ns", rand.randrange(10**9))
        if pad_to is None:
            pad_to = rand.choice([0, 0, 0, rand.randrange(64, 300)])
        return f.ptp_frame(msg_type, transport, vlan, pad_to=pad_to, **fields)

    def other(self):
        rand = self.random
        kind = rand.randrange(4)
        if kind == 0:
            return f.udp_frame(port=rand.choice([5004, 318, 321]), size=rand.randrange(60, 400))
        if kind == 1:
            return f.arp_frame()
        if kind == 2:
            return f.ipv6_ptp_frame()
        return f.filler(rand.randrange(60, 300), rand.randrange(256))

    def malformed(self):
        """A PTP frame that a tap ignores, and whether it carries the MAC error flag."""
        rand = self.random
        base = self.ptp(transport=p.UDP_IPV4, vlan=False)
        kind = rand.randrange(6)
        if kind == 0:
            return base, True
        if kind == 1:
            return f.with_bytes(base, 24, bytes([base[24] ^ 0xFF])), False
        if kind == 2:
            return f.frame(f.message(p.SYNC, seq_id=self.next_seq()), flags=1), False
        if kind == 3:
            return base[:rand.randrange(43, len(base))], False
        if kind == 4:
            return self.ptp(version=1), False
        return f.ptp_frame(p.DELAY_RESP, length=44, seq_id=self.next_seq()), False

    def any(self):
        """(frame, mac_error) from the whole mix."""
        roll = self.random.random()
        if roll < 0.6:
            return self.ptp(), False
        if roll < 0.85:
            return self.other(), False
        return self.malformed()


# =============================================================================
# Captures
# =============================================================================

def write_capture(path, frames):
    packets = []
    for frame in frames:
        packet = Ether(frame.data)
        packet.time = frame.first_cycle * tb.PERIOD_PS * 1e-12
        packets.append(packet)
    wrpcap(str(path), packets)


def decode(path):
    """tshark fields of every frame of a capture, one dict per frame."""
    command = ["tshark", "-r", str(path), "-o", "ip.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE",
               "-T", "fields", "-E", "separator=\t", "-E", "occurrence=f"]
    for name in FIELDS:
        command += ["-e", name]
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    rows = []
    for line in output.splitlines():
        values = line.split("\t")
        rows.append(dict(zip(FIELDS, values + [""] * (len(FIELDS) - len(values)))))
    return rows
