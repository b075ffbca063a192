# =============================================================================
# ptp_port_ref.py : reference of the PTP port parsers, stamps and one-step
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------

SEC_W = 48
NS_W = 30
FRAC_W = 32
TS_FRAC_W = 16
EPOCH_W = 4
LAT_W = 40
PORT_ID_W = 80
CF_W = 64

NS_PER_SEC = 1_000_000_000
SEC_MOD = 1 << SEC_W
TOD_UNITS_PER_SEC = NS_PER_SEC << FRAC_W
SECOND_TS = NS_PER_SEC << TS_FRAC_W

LAT_MAX = (1 << (LAT_W - 1)) - 1
LAT_MIN = -(1 << (LAT_W - 1))

BEAT_BYTES = 64

# 2.0833 ns per cycle in 2^-32 ns, the nominal increment at 480 MHz
INCREMENT = (2 << 32) | 0x1555_5555

ETHERTYPE_PTP = 0x88F7
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
UDP_PORTS = (319, 320)

MSG_SYNC = 0x0
MSG_DELAY_REQ = 0x1
MSG_PDELAY_REQ = 0x2
MSG_PDELAY_RESP = 0x3
MSG_FOLLOW_UP = 0x8
MSG_DELAY_RESP = 0x9
MSG_PDELAY_RESP_FOLLOW_UP = 0xA
MSG_ANNOUNCE = 0xB
MSG_SIGNALING = 0xC
MSG_MANAGEMENT = 0xD

EVENT_TYPES = (0, 1, 2, 3)
MATCHER_RX_TYPES = (MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP)

# Shortest messageLength that holds the fields the ports read
LEAST_LENGTH = {MSG_SYNC: 44, MSG_DELAY_REQ: 44, MSG_FOLLOW_UP: 44,
                MSG_PDELAY_REQ: 54, MSG_PDELAY_RESP: 54, MSG_DELAY_RESP: 54,
                MSG_PDELAY_RESP_FOLLOW_UP: 54}
HEADER_LENGTH = 34

IGNORE_REASONS = ("mac_error", "short_frame", "bad_header", "bad_version", "transport_off")


@dataclass
class PortCfg:
    rx_enable: bool = True
    tx_enable: bool = True
    ethernet: bool = True
    udp_ipv4: bool = True
    one_step: bool = False
    rx_correction: int = 0
    tx_correction: int = 0

    def pack(self):
        mask = (1 << LAT_W) - 1
        value = 0
        for bit in (self.rx_enable, self.tx_enable, self.ethernet, self.udp_ipv4, self.one_step):
            value = (value << 1) | int(bit)
        value = (value << LAT_W) | (self.rx_correction & mask)
        value = (value << LAT_W) | (self.tx_correction & mask)
        return value


# -----------------------------------------------------------------------------
# Time
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Tod:
    """Time of day of one cycle: seconds, ns and 2^-32 ns, with the epoch."""
    sec: int
    ns: int
    frac: int
    epoch: int = 0

    @staticmethod
    def from_units(units, epoch=0):
        units %= SEC_MOD * TOD_UNITS_PER_SEC
        sec, rest = divmod(units, TOD_UNITS_PER_SEC)
        ns, frac = divmod(rest, 1 << FRAC_W)
        return Tod(sec, ns, frac, epoch)

    def units(self):
        return (self.sec * NS_PER_SEC + self.ns) * (1 << FRAC_W) + self.frac

    def pack(self):
        value = (self.sec << NS_W) | self.ns
        value = (value << FRAC_W) | self.frac
        return (value << EPOCH_W) | self.epoch


class TodModel:
    """ToD of every cycle: a fixed increment, with steps that bump the epoch."""

    def __init__(self, start, increment):
        self.increment = increment
        self.values = [start]
        self.steps = {}

    def step_at(self, cycle, new_tod):
        assert cycle >= len(self.values), "step in a cycle already driven"
        self.steps[cycle] = new_tod

    def __getitem__(self, cycle):
        while len(self.values) <= cycle:
            last = self.values[-1]
            step = self.steps.get(len(self.values))
            if step is not None:
                tod = Tod(step.sec, step.ns, step.frac, (last.epoch + 1) % (1 << EPOCH_W))
            else:
                tod = Tod.from_units(last.units() + self.increment, last.epoch)
            self.values.append(tod)
        return self.values[cycle]


@dataclass(frozen=True)
class Stamp:
    sec: int
    ns: int
    frac: int

    def pack(self):
        return (((self.sec << NS_W) | self.ns) << TS_FRAC_W) | self.frac


def stamp(tod, correction):
    """ToD truncated to 16 fraction bits plus a signed 24.16 correction."""
    assert LAT_MIN <= correction <= LAT_MAX
    value = tod.ns * (1 << TS_FRAC_W) + (tod.frac >> (FRAC_W - TS_FRAC_W)) + correction
    sec = tod.sec
    if value < 0:
        value += SECOND_TS
        sec -= 1
    elif value >= SECOND_TS:
        value -= SECOND_TS
        sec += 1
    assert 0 <= value < SECOND_TS
    ns, frac = divmod(value, 1 << TS_FRAC_W)
    return Stamp(sec % SEC_MOD, ns, frac)


# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------

@dataclass
class Parsed:
    """What a port makes of a frame: not PTP (None), ignored or accepted."""
    verdict: str = "none"  # "none", "ignore" or "accept"
    reason: str = ""
    transport: str = ""  # "ethernet" or "udp"
    vlan: bool = False
    fields: dict = field(default_factory=dict)


def _byte(frame, index):
    return frame[index] if index < len(frame) else 0


def _word(frame, index, size):
    return int.from_bytes(bytes(_byte(frame, index + k) for k in range(size)), "big")


def ptp_fields(frame, offset):
    return {
        "msg_type": _byte(frame, offset) & 0xF,
        "version": _byte(frame, offset + 1) & 0xF,
        "length": _word(frame, offset + 2, 2),
        "domain": _byte(frame, offset + 4),
        "two_step": (_byte(frame, offset + 6) >> 1) & 1,
        "correction": _word(frame, offset + 8, 8),
        "source_port": _word(frame, offset + 20, 10),
        "seq_id": _word(frame, offset + 30, 2),
        "body_sec": _word(frame, offset + 34, 6),
        "body_ns": _word(frame, offset + 40, 4),
        "requesting_port": _word(frame, offset + 44, 10),
    }


def ip_header_good(frame, l2):
    total = sum(_word(frame, l2 + 2 * k, 2) for k in range(10))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


def parse(frame, enable, ethernet, udp_ipv4, error=False, check_lengths=True, check_sum=True):
    """Classify a frame by the port rules. The transmit path checks neither
    the lengths nor the IPv4 header checksum."""
    result = Parsed()
    vlan = _word(frame, 12, 2) == ETHERTYPE_VLAN
    l2 = 18 if vlan else 14
    ethertype = _word(frame, l2 - 2, 2)
    result.vlan = vlan
    if ethertype == ETHERTYPE_PTP:
        result.transport = "ethernet"
        offset = l2
    elif (ethertype == ETHERTYPE_IPV4 and (_byte(frame, l2) >> 4) == 4
          and _byte(frame, l2 + 9) == 17 and _word(frame, l2 + 22, 2) in UDP_PORTS):
        result.transport = "udp"
        offset = l2 + 28
    else:
        return result
    if not enable:
        return result
    result.fields = ptp_fields(frame, offset)
    fields = result.fields
    result.verdict = "ignore"
    length = len(frame)
    least = LEAST_LENGTH.get(fields["msg_type"], HEADER_LENGTH)
    if error:
        result.reason = "mac_error"
    elif (result.transport == "ethernet" and not ethernet) or (result.transport == "udp" and not udp_ipv4):
        result.reason = "transport_off"
    elif result.transport == "udp" and (
            (_byte(frame, l2) & 0xF) != 5 or (_byte(frame, l2 + 6) & 0x20)
            or (_word(frame, l2 + 6, 2) & 0x1FFF) or (check_sum and not ip_header_good(frame, l2))):
        result.reason = "bad_header"
    elif check_lengths and (
            fields["length"] < least
            or (result.transport == "ethernet" and length < l2 + fields["length"])
            or (result.transport == "udp" and (
                length < l2 + _word(frame, l2 + 2, 2)
                or _word(frame, l2 + 2, 2) < 20 + _word(frame, l2 + 24, 2)
                or _word(frame, l2 + 24, 2) < 8 + fields["length"]))):
        result.reason = "short_frame"
    elif fields["version"] != 2:
        result.reason = "bad_version"
    else:
        result.verdict = "accept"
        result.reason = ""
    return result


# -----------------------------------------------------------------------------
# Receive tap
# -----------------------------------------------------------------------------

def rx_events(frame, cfg, error, first_stamp, epoch, index):
    """Events of one frame on a receive tap, all in one cycle."""
    parsed = parse(frame, cfg.rx_enable, cfg.ethernet, cfg.udp_ipv4, error)
    events = {}
    if parsed.verdict == "ignore":
        events["ignore"] = parsed.reason
    elif parsed.verdict == "accept":
        fields = parsed.fields
        msg_type = fields["msg_type"]
        if msg_type in EVENT_TYPES:
            events["event"] = 1
            events["record"] = record(0, index, fields, first_stamp)
        else:
            events["general"] = 1
        if msg_type in MATCHER_RX_TYPES:
            events["msg"] = message(fields, first_stamp, epoch)
    return events


# -----------------------------------------------------------------------------
# Transmit path
# -----------------------------------------------------------------------------

def tx_one_step(frame, cfg):
    """A Sync over UDP/IPv4 with twoStepFlag clear on a one-step port."""
    parsed = parse(frame, cfg.tx_enable, cfg.ethernet, cfg.udp_ipv4, False, False, False)
    return (cfg.one_step and parsed.verdict == "accept" and parsed.transport == "udp"
            and parsed.fields["msg_type"] == MSG_SYNC and not parsed.fields["two_step"])


def tx_output(frame, cfg, egress):
    """The frame as it leaves the transmit path, given its egress time."""
    if not tx_one_step(frame, cfg):
        return bytes(frame)
    out = bytearray(frame)
    vlan = _word(frame, 12, 2) == ETHERTYPE_VLAN
    l2 = 18 if vlan else 14
    checksum = l2 + 26
    origin = l2 + 28 + 34
    out[checksum:checksum + 2] = b"\x00\x00"
    inserted = egress.sec.to_bytes(6, "big") + egress.ns.to_bytes(4, "big")
    for k, value in enumerate(inserted):
        if origin + k < len(out):
            out[origin + k] = value
    return bytes(out)


def tx_events(frame, cfg, error, egress, epoch, index):
    """Events of one transmitted frame, all in one cycle."""
    events = {}
    if error:
        return events
    parsed = parse(frame, cfg.tx_enable, cfg.ethernet, cfg.udp_ipv4, False, False, False)
    if parsed.verdict != "accept":
        return events
    fields = parsed.fields
    msg_type = fields["msg_type"]
    one_step_sync = cfg.one_step and msg_type == MSG_SYNC and not fields["two_step"]
    if msg_type in EVENT_TYPES:
        events["event"] = 1
        if one_step_sync and parsed.transport == "udp":
            events["one_step"] = 1
        else:
            events["record"] = record(1, index, fields, egress)
        if one_step_sync and parsed.transport == "ethernet":
            events["one_step_ethernet"] = 1
    if msg_type == MSG_DELAY_REQ:
        events["msg"] = message(fields, egress, epoch)
    return events


# -----------------------------------------------------------------------------
# Records and messages
# -----------------------------------------------------------------------------

RECORD_FIELDS = (("source", 2), ("index", 3), ("msg_type", 4), ("domain", 8), ("seq_id", 16),
                 ("source_port", PORT_ID_W), ("stamp", SEC_W + NS_W + TS_FRAC_W))

MSG_FIELDS = (("msg_type", 4), ("domain", 8), ("two_step", 1), ("correction", CF_W),
              ("source_port", PORT_ID_W), ("seq_id", 16), ("body_sec", SEC_W), ("body_ns", 32),
              ("requesting_port", PORT_ID_W), ("stamp", SEC_W + NS_W + TS_FRAC_W),
              ("epoch", EPOCH_W))


def record(source, index, fields, stamp_value):
    return (source, index, fields["msg_type"], fields["domain"], fields["seq_id"],
            fields["source_port"], stamp_value.pack())


def message(fields, stamp_value, epoch):
    return tuple(fields[name] for name, _ in MSG_FIELDS[:-2]) + (stamp_value.pack(), epoch)


def unpack(value, layout):
    """Fields of a packed struct, first field in the most significant bits."""
    out = []
    shift = sum(width for _, width in layout)
    for _, width in layout:
        shift -= width
        out.append((value >> shift) & ((1 << width) - 1))
    return tuple(out)
