# =============================================================================
# core.py : cycle model of sps_ptp_top at its ports and registers
# =============================================================================

from collections import defaultdict
from dataclasses import dataclass, field

from . import regs as r
from .clock import Clock, PeriodicConfig
from .match import MatchConfig, MatchPipeline, PtpMessage
from .match import Stamp as MatchStamp
from .match import port_identity
from .parser import DELAY_REQ, DELAY_RESP, FOLLOW_UP, SYNC
from .ports import RX_RECORD_DROP, TX_RECORD_DROP, PortConfig, RxPort, TxPort
from .records import SRC_EXT, SRC_RX, SRC_TX, Record, Records, record_words, source_number


@dataclass
class CycleOutputs:
    """Port values of one cycle as the model drives them."""

    sys_time: int = 0
    ptp_time: int = 0
    pps: int = 0
    perout: int = 0
    step: int = 0
    irq: int = 0
    in_ready: list = field(default_factory=list)
    tx_out: list = field(default_factory=list)


class PtpCore:
    """sps_ptp_top seen from its ports, one call of cycle() per clock cycle.

    Register writes act in their command cycle (the cycle in which bvalid
    rises). The servo is modelled as DISABLED only, so a test that enables it
    must not use the clock checks.
    """

    def __init__(self, ports=4):
        self.ports = ports
        self.in_reset = True
        self.reset(0)

    # =========================================================================
    # Reset
    # =========================================================================

    def reset(self, first_cycle):
        ports = self.ports
        self.first_cycle = first_cycle
        self.clock = Clock()
        self.clock.reset(first_cycle)
        self.rx = [RxPort(port) for port in range(ports)]
        self.tx = [TxPort(port) for port in range(ports)]
        self.records = Records(ports)
        self.matcher = MatchPipeline(MatchConfig())
        self.match_clears = {}
        self.counters = r.Counters(ports)
        self.irq = r.Interrupt()
        self.storage = {address: reg.reset for address, reg in r.STORAGE.items()}
        self.port_storage = [{offset: reg.reset for offset, reg in r.PORT_STORAGE.items()}
                             for _ in range(ports)]
        self.pending = defaultdict(list)
        self.to_matcher = {}
        self.irq_line = 0
        self.produced = defaultdict(list)
        self.offered_cycle = defaultdict(list)
        self.servo_enabled = False
        self.errors = []

    # =========================================================================
    # Configuration views
    # =========================================================================

    def port_config(self, port):
        regs = self.port_storage[port]
        rx = regs[r.PORT_RX_CORR_HI] << 32 | regs[r.PORT_RX_CORR_LO]
        tx = regs[r.PORT_TX_CORR_HI] << 32 | regs[r.PORT_TX_CORR_LO]
        return PortConfig.from_registers(regs[r.PORT_CTRL], rx, tx)

    def ext_correction(self, index):
        return self.storage[r.EXT_CORR_HI[index]] << 32 | self.storage[r.EXT_CORR_LO[index]]

    def slave_port(self):
        return self.storage[r.SLAVE_PORT]

    # =========================================================================
    # One cycle
    # =========================================================================

    def outputs(self):
        """Port values of the current cycle, before cycle() moves on."""
        clock = self.clock
        return CycleOutputs(
            sys_time=clock.sys_time_out(), ptp_time=clock.ptp_time_out(), pps=clock.pps(),
            perout=clock.perout(), step=clock.step_out(), irq=self.irq_line,
            in_ready=[int(port.in_ready()) for port in self.tx],
            tx_out=[port.presented() for port in self.tx])

    def begin(self, ext_levels=0):
        """Decisions of the current cycle taken from its ToD."""
        clock = self.clock
        clock.ext_enable = self.storage[r.EXT_CTRL]
        clock.ext_correction = [self.ext_correction(0), self.ext_correction(1)]
        clock.pps_width = self.storage[r.PPS_WIDTH]
        events = clock.begin_cycle(ext_levels)
        if events.perout_fired:
            self.irq.set(r.IRQ_PEROUT_FIRED)
        if events.perout_disarmed:
            self.irq.set(r.IRQ_PEROUT_DISARMED)
        if events.ext_events:
            self.irq.set(r.IRQ_EXT_EVENT)

    def cycle(self, rx_beats, tx_beats, out_ready, writes=()):
        """Streams and register writes of the current cycle; then move to the next.

        rx_beats and tx_beats map a port to its valid beat, out_ready is a bit
        per port, writes are (address, data, strobes) whose command cycle is
        this one.
        """
        clock = self.clock
        c = clock.cycle
        self.counters.start_cycle(c)

        # Register writes act in their command cycle, before the events of that cycle
        responses = [self.write(c, address, data, strobes) for address, data, strobes in writes]

        # Streams
        for port, beat in rx_beats.items():
            event = self.rx[port].beat(c, beat, clock, self.port_config(port))
            if event is not None:
                self.pending[event.cycle].append(event)
        for port in range(self.ports):
            events = self.tx[port].cycle(c, tx_beats.get(port), out_ready >> port & 1, clock,
                                         lambda port=port: self.port_config(port))
            for event in events:
                self.pending[event.cycle].append(event)

        # Messages that left the slave port in the previous cycle reach the matcher,
        # after a clear of the previous command cycle
        rx, tx = self.to_matcher.pop(c, (None, None))
        clear = c in self.match_clears
        self.matcher.cycle(c, clock.epoch, rx=rx, tx=tx, clear=clear,
                           config=self.match_clears.pop(c, None))
        for name in self.matcher.pulses:
            if name in r.MATCH_COUNTERS:
                self.counters.add_core(r.MATCH_COUNTERS[name])

        # Port events leaving in this cycle
        match_rx = None
        match_tx = None
        for event in self.pending.pop(c, []):
            for index in event.counters:
                self.counters.add_port(event.port, index)
            if event.record:
                self._offer(SRC_RX if event.direction == "rx" else SRC_TX, event.port, event.message,
                            event.stamp)
            if event.message is not None and event.port == self.slave_port():
                kind = event.message.msg_type
                if event.direction == "rx" and kind in (SYNC, FOLLOW_UP, DELAY_RESP):
                    match_rx = self._match_message(event)
                elif event.direction == "tx" and kind == DELAY_REQ:
                    match_tx = self._match_message(event)
        if match_rx is not None or match_tx is not None:
            self.to_matcher[c + 1] = (match_rx, match_tx)

        # External event records
        for index, seq, value in clock.records_due():
            record = Record(SRC_EXT, index, 0, 0, seq, 0, value.sec, value.ns, value.frac)
            self._offer_record(2 * self.ports + index, record)

        # Record queue
        self.records.move()
        if self.records.level():
            self.irq.set(r.IRQ_RECORD_READY)

        events = clock.end_cycle()
        if events.applied_sw_step:
            self.counters.add_core(r.SW_STEPS)
        self.irq_line = self.irq.line()
        return responses

    def _match_message(self, event):
        stamp = event.stamp
        local = MatchStamp(stamp.sec, stamp.ns, stamp.frac) if stamp is not None else MatchStamp(0, 0, 0)
        epoch = stamp.epoch if stamp is not None else 0
        return PtpMessage.of_fields(event.message, local, epoch)

    def _offer(self, source, index, message, stamp):
        record = Record(source, index, message.msg_type, message.domain, message.seq_id,
                        message.source_port, stamp.sec, stamp.ns, stamp.frac)
        self._offer_record(source_number(self.ports, source, index), record)

    def overloaded(self, window=8):
        """Records were offered faster than one per cycle over some window, or the
        record queue filled, so the datasheet allows drops that the model's
        arbiter may not make."""
        if self.records.peak >= r.RECORD_QUEUE_DEPTH:
            return True
        cycles = sorted(cycle for offered in self.offered_cycle.values() for cycle in offered)
        return any(cycles[index + window] - cycles[index] < window for index in range(len(cycles) - window))

    def _offer_record(self, number, record):
        self.produced[number].append(record)
        self.offered_cycle[number].append(self.clock.cycle)
        if not self.records.offer(number, record):
            self.irq.set(r.IRQ_RECORD_DROP)
            if number < self.ports:
                self.counters.add_port(number, RX_RECORD_DROP)
            elif number < 2 * self.ports:
                self.counters.add_port(number - self.ports, TX_RECORD_DROP)
            else:
                self.counters.add_core(r.EXT0_RECORD_DROP + number - 2 * self.ports)

    # =========================================================================
    # Register access
    # =========================================================================

    def response(self, address):
        return r.OKAY if r.decode(address, self.ports) is not None else r.SLVERR

    def refused(self, address, data, strobes):
        """Writes that the control port refuses with SLVERR and no effect."""
        storage = self.storage
        mask = r.strobe_mask(strobes)
        if address == r.CLOCK_CMD and strobes & 1:
            command = data & 3
            if command in (r.CMD_SET, r.CMD_STEP) and storage[r.CLOCK_NS] >= r.NS_PER_SEC:
                return True
            return command == r.CMD_FREQ and bool(storage[r.SERVO_CTRL] & r.SERVO_ENABLE)
        if address in (r.FREQ_MAX, r.SLAVE_PORT):
            reg = r.STORAGE[address]
            new = (storage[address] & ~mask | data & mask) & reg.mask
            return new > r.FREQ_MAX_LIMIT if address == r.FREQ_MAX else new >= self.ports
        if address == r.PEROUT_CTRL and strobes & 1 and data & r.PEROUT_ARM:
            fraction = storage[r.PEROUT_PERIOD_FRAC]
            num, den = fraction & 0xFFFF, fraction >> 16
            return (bool(data & r.PEROUT_DISARM) or (num != 0 and num >= den)
                    or (storage[r.PEROUT_PERIOD_NS] == 0 and num == 0)
                    or storage[r.PEROUT_NS] >= r.NS_PER_SEC)
        return False

    def write(self, k, address, data, strobes):
        """A write whose command cycle is k; return its response."""
        kind = r.decode(address, self.ports)
        address &= 0xFFFC
        mask = r.strobe_mask(strobes)
        if kind is None or self.refused(address, data, strobes):
            return r.SLVERR
        if kind[0] == "storage":
            reg = kind[1]
            old = self.storage[address]
            new = (old & ~mask | data & mask) & reg.mask
            self.storage[address] = new
            self._side_effect(k, address, old, new)
        elif kind[0] == "port":
            _, port, reg = kind
            offset = (address - r.PORT_BASE) % r.PORT_STRIDE
            old = self.port_storage[port][offset]
            self.port_storage[port][offset] = (old & ~mask | data & mask) & reg.mask
        elif kind[0] == "counter":
            self.counters.clear_port(kind[1], kind[2])
        elif kind[0] == "core_counter":
            self.counters.clear_core(kind[1])
        elif address == r.IRQ_STATUS:
            self.irq.clear(data & mask)
        elif address == r.CLOCK_CMD and strobes & 1:
            self._clock_command(k, data & 3)
        elif address == r.PEROUT_CTRL and strobes & 1:
            if data & r.PEROUT_ARM:
                self.clock.arm(k, self._periodic_config())
            elif data & r.PEROUT_DISARM:
                self.clock.disarm(k)
        return r.OKAY

    def _side_effect(self, k, address, old, new):
        storage = self.storage
        if address == r.IRQ_MASK:
            self.irq.mask = new
        elif address in (r.NOMINAL_INC_HI, r.NOMINAL_INC_LO):
            self.clock.write_nominal(k, storage[r.NOMINAL_INC_HI] << 32 | storage[r.NOMINAL_INC_LO])
        elif address == r.FREQ_MAX:
            self.clock.write_freq_max(k, new)
        elif address in r.MATCH_CONFIG:
            self.match_clears[k + 1] = MatchConfig(
                domain=storage[r.DOMAIN],
                parent_port=port_identity(storage[r.PARENT_ID_HI] << 32 | storage[r.PARENT_ID_LO],
                                          storage[r.PARENT_PORT]),
                own_port=port_identity(storage[r.OWN_ID_HI] << 32 | storage[r.OWN_ID_LO],
                                       storage[r.OWN_PORT]))
        elif address == r.SERVO_CTRL and new & r.SERVO_ENABLE:
            self.servo_enabled = True

    def _clock_command(self, k, command):
        storage = self.storage
        sec = storage[r.CLOCK_SEC_HI] << 32 | storage[r.CLOCK_SEC_LO]
        operand = (sec, storage[r.CLOCK_NS], storage[r.CLOCK_FRAC])
        if command == r.CMD_SET:
            self.clock.command(k, "set", operand)
        elif command == r.CMD_STEP:
            self.clock.command(k, "step", operand)
        elif command == r.CMD_FREQ:
            self.clock.command(k, "freq", storage[r.FREQ])
        else:
            self.clock.command(k, "snapshot")

    def _periodic_config(self):
        storage = self.storage
        fraction = storage[r.PEROUT_PERIOD_FRAC]
        return PeriodicConfig(sec=storage[r.PEROUT_SEC_HI] << 32 | storage[r.PEROUT_SEC_LO],
                              ns=storage[r.PEROUT_NS], period_ns=storage[r.PEROUT_PERIOD_NS],
                              num=fraction & 0xFFFF, den=fraction >> 16,
                              width=storage[r.PEROUT_WIDTH])

    def read(self, address):
        """Value a read returns in the current cycle, without side effects.

        RECORD_WORD0 returns the head of the record queue; pop() latches it.
        """
        kind = r.decode(address, self.ports)
        address &= 0xFFFC
        clock = self.clock
        if kind is None:
            return 0
        if kind[0] == "storage":
            return self.storage[address]
        if kind[0] == "port":
            offset = (address - r.PORT_BASE) % r.PORT_STRIDE
            return self.port_storage[kind[1]][offset]
        if kind[0] == "counter":
            return self.counters.port[kind[1]][kind[2]]
        if kind[0] == "core_counter":
            return self.counters.core[kind[1]]
        if kind[0] == "record":
            if kind[1] == 0:
                head = self.records.queue[0] if self.records.queue else None
                return record_words(head)[0]
            return self.records.word(kind[1])
        if address in r.READ_ONLY:
            return r.READ_ONLY[address]
        if address == r.CONFIG:
            return self.ports
        if address == r.IRQ_STATUS:
            return self.irq.status
        if address == r.CLOCK_CMD:
            return 0
        if address == r.PEROUT_CTRL:
            return int(clock.armed())
        if address == r.RECORD_STATUS:
            return self.records.level()
        if address == r.EPOCH:
            return clock.epoch
        tod, sys = clock.snapshot
        snapshot = {
            r.SNAP_SEC_HI: tod.sec >> 32, r.SNAP_SEC_LO: tod.sec & 0xFFFF_FFFF, r.SNAP_NS: tod.ns,
            r.SNAP_FRAC: tod.frac, r.SNAP_SYS_HI: sys >> 64, r.SNAP_SYS_MID: sys >> 32 & 0xFFFF_FFFF,
            r.SNAP_SYS_FRAC: sys & 0xFFFF_FFFF,
        }
        if address in snapshot:
            return snapshot[address]
        return 0

    def pop(self):
        """A read of RECORD_WORD0: the head moves into the latch."""
        return self.records.pop()
