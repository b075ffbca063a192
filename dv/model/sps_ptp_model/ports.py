# =============================================================================
# ports.py : receive taps and transmit paths
# =============================================================================

from dataclasses import dataclass, field

from . import parser as ptp

BEAT_BYTES = 64

# Port counter indices
RX_EVENT = 0
RX_GENERAL = 1
RX_IGN_MAC_ERROR = 2
RX_IGN_SHORT = 3
RX_IGN_HEADER = 4
RX_IGN_VERSION = 5
RX_IGN_TRANSPORT = 6
TX_EVENT = 7
TX_ONE_STEP = 8
TX_ONE_STEP_ETH = 9
TX_RESET_DROP = 10
RX_RECORD_DROP = 11
TX_RECORD_DROP = 12
PORT_COUNTERS = 13

PORT_COUNTER_NAMES = ("RX_EVENT", "RX_GENERAL", "RX_IGN_MAC_ERROR", "RX_IGN_SHORT",
                      "RX_IGN_HEADER", "RX_IGN_VERSION", "RX_IGN_TRANSPORT", "TX_EVENT",
                      "TX_ONE_STEP", "TX_ONE_STEP_ETH", "TX_RESET_DROP", "RX_RECORD_DROP",
                      "TX_RECORD_DROP")

IGNORE_COUNTER = {
    ptp.MAC_ERROR: RX_IGN_MAC_ERROR,
    ptp.TRANSPORT_OFF: RX_IGN_TRANSPORT,
    ptp.BAD_HEADER: RX_IGN_HEADER,
    ptp.SHORT: RX_IGN_SHORT,
    ptp.BAD_VERSION: RX_IGN_VERSION,
}

# A frame's record, message and counters leave its port this many cycles
# after its last beat
EVENT_DELAY = 3


@dataclass
class PortConfig:
    rx_enable: bool = False
    tx_enable: bool = False
    ethernet: bool = False
    udp_ipv4: bool = False
    one_step: bool = False
    rx_correction: int = 0
    tx_correction: int = 0

    @classmethod
    def from_registers(cls, ctrl, rx_correction=0, tx_correction=0):
        return cls(bool(ctrl & 1), bool(ctrl >> 1 & 1), bool(ctrl >> 2 & 1), bool(ctrl >> 3 & 1),
                   bool(ctrl >> 4 & 1), rx_correction, tx_correction)


@dataclass
class Beat:
    data: bytes
    keep: int
    last: int
    user: int
    dont_care: frozenset = frozenset()

    def valid_bytes(self):
        return self.data[:bin(self.keep).count("1")]


@dataclass
class PortEvent:
    """What a frame makes when it leaves its port: counters, a record, a message."""

    port: int
    direction: str
    cycle: int
    counters: list = field(default_factory=list)
    message: object = None
    stamp: object = None
    record: bool = False


# =============================================================================
# Receive tap
# =============================================================================

class RxPort:
    def __init__(self, index):
        self.index = index
        self.reset()

    def reset(self):
        # After reset a frame may be in progress, so beats up to and
        # including the first tlast are ignored
        self.skipping = True
        self.data = b""
        self.config = None
        self.stamp = None

    def beat(self, cycle, beat, clock, config):
        """One beat in cycle; return the frame's PortEvent at its last beat."""
        if self.skipping:
            if beat.last:
                self.skipping = False
            return None
        if self.config is None:
            self.config = config
            self.stamp = clock.stamp(config.rx_correction)
        self.data += beat.valid_bytes()
        if not beat.last:
            return None
        event = self.finish(cycle, bool(beat.user))
        self.data = b""
        self.config = None
        return event

    def finish(self, cycle, mac_error):
        config = self.config
        if not config.rx_enable:
            return None
        message, reason = ptp.classify_rx(self.data, mac_error, config.ethernet, config.udp_ipv4)
        if message is None:
            return None
        event = PortEvent(self.index, "rx", cycle + EVENT_DELAY)
        if reason is not None:
            event.counters.append(IGNORE_COUNTER[reason])
            return event
        event.message = message
        event.stamp = self.stamp
        if message.event:
            event.counters.append(RX_EVENT)
            event.record = True
        else:
            event.counters.append(RX_GENERAL)
        return event


# =============================================================================
# Transmit path
# =============================================================================

ABORT_BEAT = Beat(bytes(BEAT_BYTES), 1, 1, 1)


def origin_bytes(egress):
    return (egress.sec % (1 << 48)).to_bytes(6, "big") + egress.ns.to_bytes(4, "big")


class TxFrame:
    """A frame in the path, judged when its first beat enters the output register."""

    def __init__(self, first, config):
        self.config = config
        self.data = b""
        self.beats_out = 0
        self.beats_loaded = 0
        self.egress = None
        self.one_step = False
        candidate = ptp.classify_tx(first.valid_bytes(), config.ethernet, config.udp_ipv4)
        self.first_view = candidate if config.tx_enable else None
        if self.first_view is not None:
            view = self.first_view
            self.one_step = (view.transport == ptp.UDP_IPV4 and view.msg_type == ptp.SYNC
                             and not view.two_step and config.one_step)

    def shown(self, beat, index):
        """Output data of beat index of this frame."""
        if not self.one_step:
            return beat
        view = self.first_view
        data = bytearray(beat.data)
        dont_care = set()
        size = bin(beat.keep).count("1")
        start = index * BEAT_BYTES
        fields = {view.udp_checksum_offset: b"\x00\x00"}
        if index >= 1 and self.egress is not None:
            fields[view.origin_offset] = origin_bytes(self.egress)
        for offset, value in fields.items():
            for position, byte in enumerate(value):
                target = offset + position - start
                if 0 <= target < BEAT_BYTES:
                    data[target] = byte
                    if target >= size:
                        dont_care.add(target)
        return Beat(bytes(data), beat.keep, beat.last, beat.user, frozenset(dont_care))


class TxPort:
    """Output register, middle stage and skid register (9.1 of the datasheet)."""

    def __init__(self, index):
        self.index = index
        self.reset()

    def reset(self):
        self.output = None
        self.middle = None
        self.skid = None
        self.ready_before = False
        self.first = True
        self.dropping = True
        self.in_frame = None
        self.errors = []

    def in_ready(self):
        return self.ready_before and not self.first

    def presented(self):
        """The beat shown at the output in this cycle, or None."""
        if self.output is None:
            return None
        beat, frame, index = self.output
        return beat if frame is None else frame.shown(beat, index)

    def cycle(self, cycle, in_beat, out_ready, clock, config_of_port):
        """Advance one cycle; in_beat is the input beat offered (tvalid high) or None.

        Return the PortEvents that leave the path (their cycle says when).
        """
        events = []
        taken_out = self.output is not None and out_ready
        if taken_out:
            beat, frame, index = self.output
            if frame is not None:
                if index == 0:
                    frame.egress = clock.stamp(frame.config.tx_correction)
                frame.data += beat.valid_bytes()
                if beat.last:
                    event = self._finish(frame, cycle, bool(beat.user))
                    if event is not None:
                        events.append(event)

        incoming = None
        if in_beat is not None and self.in_ready():
            if self.dropping:
                if in_beat.last:
                    self.dropping = False
                    events.append(PortEvent(self.index, "tx", cycle + EVENT_DELAY, [TX_RESET_DROP]))
            else:
                if self.in_frame is None:
                    self.in_frame = [None, 0]
                incoming = (in_beat, self.in_frame, self.in_frame[1])
                self.in_frame[1] += 1
                if in_beat.last:
                    self.in_frame = None

        if self.first:
            self.output = (ABORT_BEAT, None, 0)
        elif self.output is None or taken_out:
            self.output = self._load(self.middle, config_of_port)
            if self.skid is not None:
                self.middle = self.skid
                self.skid = incoming
                if incoming is not None:
                    self.errors.append(f"cycle {cycle}: skid and input beat in one cycle")
            else:
                self.middle = incoming
        elif incoming is not None:
            if self.middle is None:
                self.middle = incoming
            elif self.skid is None:
                self.skid = incoming
            else:
                self.errors.append(f"cycle {cycle}: input beat with every stage full")

        self.first = False
        self.ready_before = bool(out_ready)
        return events

    def _load(self, entry, config_of_port):
        """A beat moves into the output register; a first beat judges its frame."""
        if entry is None:
            return None
        beat, holder, index = entry
        if index == 0:
            holder[0] = TxFrame(beat, config_of_port())
        return (beat, holder[0], index)

    def _finish(self, frame, cycle, error):
        view = frame.first_view
        if view is None or error:
            return None
        message = ptp.classify_tx(frame.data, frame.config.ethernet, frame.config.udp_ipv4)
        if message is None or not message.event:
            return None
        event = PortEvent(self.index, "tx", cycle + EVENT_DELAY, [TX_EVENT], message, frame.egress)
        if frame.one_step:
            event.counters.append(TX_ONE_STEP)
        else:
            event.record = True
            if (message.transport == ptp.ETHERNET and message.msg_type == ptp.SYNC
                    and not message.two_step and frame.config.one_step):
                event.counters.append(TX_ONE_STEP_ETH)
        return event
