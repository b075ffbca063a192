# =============================================================================
# match.py : slave port message matcher, bit exact
# =============================================================================

from dataclasses import dataclass

NS_PER_SEC = 1_000_000_000
SEC_W = 48
NS_W = 30
CF_W = 64
EPOCH_W = 4
COUNTER_MAX = (1 << 32) - 1

# messageType
MSG_SYNC = 0x0
MSG_DELAY_REQ = 0x1
MSG_FOLLOW_UP = 0x8
MSG_DELAY_RESP = 0x9

# ptp_sample_kind_e
SAMPLE_SYNC = 0
SAMPLE_DELAY = 1

NEAR_LIMIT = 1 << 47

MATCH_EVENTS = ("sync_replaced", "follow_up_unmatched", "delay_resp_unmatched",
                "delay_resp_no_sync", "stale_epoch", "sync_sample", "delay_sample", "bad_origin")


# =============================================================================
# Bit helpers
# =============================================================================

def wrap(value, bits):
    return value & ((1 << bits) - 1)


def signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def port_identity(clock_identity, port_number):
    """80-bit sourcePortIdentity as carried in ptp_msg_t (clockIdentity above portNumber)."""
    return (wrap(clock_identity, 64) << 16) | wrap(port_number, 16)


# =============================================================================
# Messages and samples
# =============================================================================

@dataclass(frozen=True)
class Stamp:
    """Local timestamp: seconds (48 bits), ns (30 bits, below 10^9), fraction (16 bits)."""

    sec: int
    ns: int
    frac: int = 0


@dataclass
class PtpMessage:
    """Fields of ptp_msg_t for one slave-port message.

    correction is the correctionField in 2^-16 ns (signed or as 64 raw bits),
    source_port and requesting_port are 80-bit port identities (see port_identity),
    body_sec and body_ns are the body timestamp (originTimestamp, preciseOriginTimestamp
    or receiveTimestamp; body_ns is the raw 32-bit field). stamp and epoch are the local
    timestamp of an event message and the epoch it was taken in.
    """

    msg_type: int
    domain: int = 0
    two_step: bool = False
    correction: int = 0
    source_port: int = 0
    seq_id: int = 0
    body_sec: int = 0
    body_ns: int = 0
    requesting_port: int = 0
    stamp: Stamp = Stamp(0, 0, 0)
    epoch: int = 0

    @classmethod
    def of_fields(cls, fields, stamp=None, epoch=0):
        """Message from any object with the parsed field names (a parser frame)."""
        return cls(fields.msg_type, fields.domain, bool(fields.two_step), fields.correction,
                   fields.source_port, fields.seq_id, fields.body_sec, fields.body_ns,
                   fields.requesting_port, stamp or Stamp(0, 0, 0), epoch)


@dataclass
class Sample:
    """Sample from the matcher to the servo (ptp_sample_t).

    value is the signed 48.16 ns value of a near sample, and far_sec (signed) and far_ns
    the normalized seconds and ns of a far sync sample. The fields a sample does not use
    are zero: far_sec and far_ns of a near sample, value of a far one, and all three of a
    far delay sample.
    """

    kind: int
    far: bool
    value: int = 0
    far_sec: int = 0
    far_ns: int = 0
    epoch: int = 0

    def fields(self):
        """Raw field values as in ptp_sample_t."""
        return {
            "kind": self.kind,
            "far": int(self.far),
            "value": wrap(self.value, CF_W),
            "far_sec": wrap(self.far_sec, SEC_W),
            "far_ns": wrap(self.far_ns, NS_W),
            "epoch": self.epoch,
        }

    def fields_match(self, raw):
        """True if the raw fields in raw (a dict like fields()) are those of the sample."""
        widths = {"kind": 1, "far": 1, "value": CF_W, "far_sec": SEC_W, "far_ns": NS_W,
                  "epoch": EPOCH_W}
        return all(wrap(raw[name], widths[name]) == expected
                   for name, expected in self.fields().items())


# =============================================================================
# Differences of PTP times
# =============================================================================

@dataclass(frozen=True)
class Difference:
    far: bool
    value: int
    far_sec: int
    far_ns: int


def _normalized(ds, dn):
    if dn < 0:
        return ds - 1, dn + NS_PER_SEC
    return ds, dn


def difference(sec_a, ns_a, frac_a, sec_b, ns_b, extra):
    """a - b - extra, with a = (sec, ns, frac16), b = (sec, raw 32-bit ns) and extra in 2^-16 ns.

    Seconds differ modulo 2^48. Beyond +-2 s, or when the 48.16 value leaves +-2^47,
    the result is far and carries the normalized seconds and ns.
    """
    ds = signed(sec_a - sec_b, SEC_W)
    dn = ns_a - ns_b
    far_sec, far_ns = _normalized(ds, dn)
    if ds > 2 or ds < -2:
        return Difference(True, 0, far_sec, far_ns)
    value = signed(((ds * NS_PER_SEC + dn) << 16) + frac_a - signed(extra, CF_W), CF_W)
    if value >= NEAR_LIMIT or value < -NEAR_LIMIT:
        return Difference(True, 0, far_sec, far_ns)
    return Difference(False, value, 0, 0)


def delay_difference(sec_t4, ns_t4, sec_t3, ns_t3, frac_t3, c4):
    """t4 - t3 - c4 with t4 the whole-ns receiveTimestamp and t3 the local stamp."""
    ds = signed(sec_t4 - sec_t3, SEC_W)
    dn = ns_t4 - ns_t3
    if ds > 2 or ds < -2:
        return Difference(True, 0, 0, 0)
    value = signed(((ds * NS_PER_SEC + dn) << 16) - frac_t3 - signed(c4, CF_W), CF_W)
    if value >= NEAR_LIMIT or value < -NEAR_LIMIT:
        return Difference(True, 0, 0, 0)
    return Difference(False, value, 0, 0)


# =============================================================================
# Matcher
# =============================================================================

@dataclass
class WaitingSync:
    stamp: Stamp
    correction: int
    seq_id: int
    epoch: int


@dataclass
class WaitingDelayReq:
    stamp: Stamp
    seq_id: int
    epoch: int


@dataclass
class MatchConfig:
    """Slave port configuration; port identities are 80-bit (see port_identity)."""

    domain: int = 0
    parent_port: int = 0
    own_port: int = 0


class Matcher:
    """Matcher of the slave port (sps_ptp_match), one call per cycle with a message.

    cycle(epoch, rx=..., tx=...) takes the clock's current epoch and at most one rx
    message (Sync, Follow_Up, Delay_Resp) and one tx Delay_Req of one cycle, and returns
    the Sample sent to the servo in answer, or None. events holds the event names
    (MATCH_EVENTS) raised by the last call, pulses the same with repeats (a stale Sync
    and a stale Delay_Req of one cycle are two stale_epoch pulses), and counters their
    saturating counts. Call clear() for a write of the slave port, domain or a port
    identity (configure() does both). An epoch change is seen at the next call, or at
    once through set_epoch().
    """

    def __init__(self, config=None):
        self.config = config or MatchConfig()
        self.counters = {name: 0 for name in MATCH_EVENTS}
        self.events = frozenset()
        self.pulses = ()
        self.previous_epoch = 0
        self.waiting_sync = None
        self.last_sync = None
        self.waiting_delay_req = None

    # =========================================================================
    # Configuration
    # =========================================================================

    def clear(self):
        self.waiting_sync = None
        self.last_sync = None
        self.waiting_delay_req = None

    def configure(self, **fields):
        for name, value in fields.items():
            if not hasattr(self.config, name):
                raise AttributeError(name)
            setattr(self.config, name, value)
        self.clear()

    def set_epoch(self, epoch):
        epoch = wrap(epoch, EPOCH_W)
        if epoch != self.previous_epoch:
            self.clear()
        self.previous_epoch = epoch

    # =========================================================================
    # Messages
    # =========================================================================

    def rx(self, message, epoch):
        return self.cycle(epoch, rx=message)

    def tx(self, message, epoch):
        return self.cycle(epoch, tx=message)

    def cycle(self, epoch, rx=None, tx=None):
        self._events = []
        self.set_epoch(epoch)
        epoch = self.previous_epoch
        sample = None

        if rx is not None and self._accepted(rx):
            if rx.msg_type == MSG_SYNC:
                sample = self._sync(rx, epoch)
            elif rx.msg_type == MSG_FOLLOW_UP:
                sample = self._follow_up(rx)
            elif rx.msg_type == MSG_DELAY_RESP:
                sample = self._delay_resp(rx)

        if tx is not None and tx.msg_type == MSG_DELAY_REQ and tx.domain == self.config.domain:
            self._delay_req(tx, epoch)

        self.events = frozenset(self._events)
        self.pulses = tuple(self._events)
        for name in self._events:
            self.counters[name] = min(self.counters[name] + 1, COUNTER_MAX)
        return sample

    def _accepted(self, message):
        return (message.domain == self.config.domain
                and wrap(message.source_port, 80) == wrap(self.config.parent_port, 80))

    def _sync(self, message, epoch):
        if wrap(message.epoch, EPOCH_W) != epoch:
            self._events.append("stale_epoch")
            return None
        if self.waiting_sync is not None:
            self._events.append("sync_replaced")
            self.waiting_sync = None
        if message.two_step:
            self.waiting_sync = WaitingSync(message.stamp, signed(message.correction, CF_W),
                                            message.seq_id, epoch)
            return None
        return self._sync_sample(message.stamp, message.body_sec, message.body_ns,
                                 signed(message.correction, CF_W), epoch)

    def _follow_up(self, message):
        waiting = self.waiting_sync
        if waiting is None or waiting.seq_id != message.seq_id:
            self._events.append("follow_up_unmatched")
            return None
        self.waiting_sync = None
        correction = signed(waiting.correction + signed(message.correction, CF_W), CF_W)
        return self._sync_sample(waiting.stamp, message.body_sec, message.body_ns, correction,
                                 waiting.epoch)

    def _sync_sample(self, stamp, body_sec, body_ns, correction, epoch):
        if body_ns >= NS_PER_SEC:
            self._events.append("bad_origin")
            return None
        result = difference(stamp.sec, stamp.ns, stamp.frac, body_sec, body_ns, correction)
        self.last_sync = None if result.far else result.value
        self._events.append("sync_sample")
        return Sample(SAMPLE_SYNC, result.far, result.value, result.far_sec, result.far_ns, epoch)

    def _delay_req(self, message, epoch):
        if wrap(message.epoch, EPOCH_W) != epoch:
            self._events.append("stale_epoch")
            return
        self.waiting_delay_req = WaitingDelayReq(message.stamp, message.seq_id, epoch)

    def _delay_resp(self, message):
        waiting = self.waiting_delay_req
        if (waiting is None or waiting.seq_id != message.seq_id
                or wrap(message.requesting_port, 80) != wrap(self.config.own_port, 80)):
            self._events.append("delay_resp_unmatched")
            return None
        self.waiting_delay_req = None
        if self.last_sync is None:
            self._events.append("delay_resp_no_sync")
            return None

        result = delay_difference(message.body_sec, message.body_ns, waiting.stamp.sec,
                                  waiting.stamp.ns, waiting.stamp.frac, message.correction)
        self._events.append("delay_sample")
        if result.far:
            return Sample(SAMPLE_DELAY, True, 0, 0, 0, waiting.epoch)
        return Sample(SAMPLE_DELAY, False, (self.last_sync + result.value) >> 1, 0, 0,
                      waiting.epoch)


# =============================================================================
# Matcher with its output timing
# =============================================================================

SAMPLE_LATENCY = 9
NO_SYNC_LATENCY = 7
EVENT_LATENCY = 2
SAMPLE_EVENTS = ("sync_sample", "delay_sample")


class MatchPipeline:
    """Matcher (sps_ptp_match) cycle by cycle, one call of cycle() for every cycle.

    A message judged in cycle m gives its sample and its sync_sample or delay_sample
    pulse in m + 9, delay_resp_no_sync in m + 7 and its other events in m + 2. A clear
    reaching the matcher in m discards the samples and sample counts still in flight,
    those that would leave in m included, and the delay_resp_no_sync pulses due after m.
    """

    def __init__(self, config=None):
        self.matcher = Matcher(config)
        self.in_flight = []
        self.counters = {name: 0 for name in MATCH_EVENTS}
        self.discarded = []
        self.sample = None
        self.pulses = ()

    @property
    def config(self):
        return self.matcher.config

    def cycle(self, m, epoch, rx=None, tx=None, clear=False, config=None):
        """Cycle m; clear and config are those reaching the matcher in m.

        Returns the sample leaving the matcher in m, or None. pulses holds the events
        leaving in m, with repeats.
        """
        if clear:
            kept = []
            for entry in self.in_flight:
                leave, name, sample = entry
                cut = leave >= m if name in SAMPLE_EVENTS else (name == "delay_resp_no_sync" and leave > m)
                (self.discarded if cut else kept).append(entry)
            self.in_flight = kept
            if config is not None:
                self.matcher.config = config
            self.matcher.clear()

        sample = self.matcher.cycle(epoch, rx=rx, tx=tx)
        for name in self.matcher.pulses:
            if name in SAMPLE_EVENTS:
                self.in_flight.append((m + SAMPLE_LATENCY, name, sample))
            elif name == "delay_resp_no_sync":
                self.in_flight.append((m + NO_SYNC_LATENCY, name, None))
            else:
                self.in_flight.append((m + EVENT_LATENCY, name, None))

        leaving = [entry for entry in self.in_flight if entry[0] == m]
        self.in_flight = [entry for entry in self.in_flight if entry[0] != m]
        self.pulses = tuple(name for _, name, _ in leaving)
        for name in self.pulses:
            self.counters[name] = min(self.counters[name] + 1, COUNTER_MAX)
        samples = [sample for _, name, sample in leaving if name in SAMPLE_EVENTS]
        self.sample = samples[0] if samples else None
        return self.sample
