# =============================================================================
# ptp_scoreboard.py : replay of the port trace through the model
# =============================================================================

from collections import Counter, defaultdict

import ptp_env as tb  # noqa: F401  (puts the model on the path)

from sps_ptp_model import regs as r
from sps_ptp_model.core import PtpCore
from sps_ptp_model.ports import Beat
from sps_ptp_model.records import record_words, source_number

# Register reads are compared with the model's value in any cycle from the
# read address to this many cycles after the read data. The model's value in
# the cycle of the read address is the one that the datasheet gives for a
# counter, and the later ones allow for status bits, whose cycles it does not
# fix.
READ_SLACK = 16

# irq_o is compared only in cycles where the model's line has not changed for
# this many cycles on either side, for the same reason.
IRQ_GUARD = 24

# A record offered this long before a read of RECORD_WORD0 must be in the
# record queue when no record has been dropped.
RECORD_LATENCY = 64

ERRORS_PER_KIND = 8

def in_reset(trace, cycle):
    """rst_ni was high in the three cycles before and in this one (release at the third edge)."""
    if cycle < 3:
        return True
    return any(trace.reset[cycle - offset] for offset in range(4))


class Segment:
    """Bookkeeping of the records between two resets."""

    def __init__(self, first_cycle):
        self.first_cycle = first_cycle
        self.next = defaultdict(int)
        self.skipped = defaultdict(int)
        self.read = defaultdict(int)
        self.latch = None
        self.core = None


class Scoreboard:
    def __init__(self, env, log=None):
        self.env = env
        self.trace = env.trace
        self.log = log
        self.errors = []
        self.kinds = Counter()
        self.checked = Counter()
        self.segments = []
        self.skip_clock = False
        # Outputs held in the power-up reset are checked by the reset tests
        # alone, so that one fault there does not fail every test
        self.check_power_up = False

    def error(self, kind, text):
        self.kinds[kind] += 1
        if self.kinds[kind] <= ERRORS_PER_KIND:
            self.errors.append(f"{kind}: {text}")
            if self.log is not None:
                self.log.error(f"{kind}: {text}")

    # =========================================================================
    # Access events
    # =========================================================================

    def _writes_by_command_cycle(self):
        """Pair each write with its response; the command cycle is the response cycle."""
        trace = self.trace
        writes = [item for cycle in sorted(trace.writes) for item in
                  ((cycle, write) for write in trace.writes[cycle])]
        responses = list(trace.write_resps)
        by_cycle = defaultdict(list)
        self.write_checks = []
        for index, (cycle, write) in enumerate(writes):
            if index >= len(responses):
                break
            k, resp = responses[index]
            by_cycle[k].append(write)
            self.write_checks.append((cycle, k, write, resp))
        return by_cycle

    def _reads(self):
        by_end = defaultdict(list)
        by_issue = defaultdict(list)
        for issued, address, cycle, data, resp in self.trace.read_data:
            by_end[cycle].append((issued, address, cycle, data, resp))
            by_issue[issued].append((issued, address & 0xFFFC, cycle))
        return by_end, by_issue

    # =========================================================================
    # Replay
    # =========================================================================

    def run(self):
        trace = self.trace
        writes = self._writes_by_command_cycle()
        reads, reads_issued = self._reads()
        window = []
        sampled = {}
        irq_model = []
        core = None
        segment = None
        write_responses = {k: (write, resp) for _, k, write, resp in self.write_checks}

        for cycle in range(trace.cycles):
            if in_reset(trace, cycle):
                if self.segments or self.check_power_up:
                    self._check_reset_outputs(cycle)
                core = None
                irq_model.append(None)
                continue
            if core is None:
                core = PtpCore(trace.ports)
                core.reset(cycle)
                segment = Segment(cycle)
                segment.core = core
                self.segments.append(segment)

            core.begin(trace.misc[cycle] >> tb.MISC_EXT & 3)
            outputs = core.outputs()
            self._compare_outputs(cycle, outputs, core)
            irq_model.append(outputs.irq)

            # Model values from the cycle of each read address on, then the
            # reads that end in this cycle and the windows of the others
            for key in reads_issued.pop(cycle, []):
                sampled[key] = set()
            for (_, word, _), values in sampled.items():
                values.add(core.read(word))
            for item in reads.pop(cycle, []):
                issued, address, end = item[0], item[1] & 0xFFFC, item[2]
                values = sampled.pop((issued, address, end), set())
                if issued < segment.first_cycle:
                    continue
                self._read(core, segment, item, window, values)
            for entry in window:
                if cycle <= entry["end"] + READ_SLACK:
                    entry["values"].add(core.read(entry["address"]))
            for entry in [entry for entry in window if cycle >= entry["end"] + READ_SLACK]:
                self._judge_read(entry)
                window.remove(entry)

            rx = {port: self._beat(beat) for port, beat in trace.rx.get(cycle, {}).items()}
            tx = {port: self._beat(beat) for port, beat in trace.tx_in.get(cycle, {}).items()}
            ready = trace.stream[cycle] >> tb.STREAM_TX_OUT_READY & 0xF
            writes_now = writes.get(cycle, ())
            responses = core.cycle(rx, tx, ready, writes_now)
            for write, expected in zip(writes_now, responses):
                resp = write_responses[cycle][1]
                self.checked["write"] += 1
                if resp != expected:
                    self.error("write response", f"cycle {cycle}: write of {write[1]:#x} to {write[0]:#06x} "
                               f"answered {resp}, expected {expected}")
                if write[0] & 0xFFFC == r.SERVO_CTRL and write[1] & r.SERVO_ENABLE:
                    self.skip_clock = True
            for port in core.tx:
                for text in port.errors:
                    self.error("model", text)
                port.errors.clear()

        for entry in window:
            self._judge_read(entry)
        self._check_irq(irq_model)
        if self.segments:
            self._check_records_final(self.segments[-1])
        return self.errors

    @staticmethod
    def _beat(beat):
        return Beat(beat.data, beat.keep, beat.last, beat.user)

    # =========================================================================
    # Outputs
    # =========================================================================

    def _check_reset_outputs(self, cycle):
        trace = self.trace
        stream = trace.stream[cycle]
        axil = trace.axil[cycle]
        misc = trace.misc[cycle]
        if stream >> tb.STREAM_TX_IN_READY & 0xF or stream >> tb.STREAM_TX_OUT_VALID & 0xF:
            self.error("reset", f"cycle {cycle}: tx_in tready or tx_out tvalid high in reset")
        ready_mask = 1 << (tb.AXIL_AW + 1) | 1 << (tb.AXIL_W + 1) | 1 << (tb.AXIL_AR + 1)
        valid_mask = 1 << tb.AXIL_B | 1 << tb.AXIL_R
        if axil & (ready_mask | valid_mask):
            self.error("reset", f"cycle {cycle}: AXI4-Lite ready or valid high in reset ({axil:#05x})")
        if misc & 0xF:
            self.error("reset", f"cycle {cycle}: pps, perout, ptp_step or irq high in reset")
        if trace.sys_time[cycle] or trace.ptp_time[cycle]:
            self.error("reset", f"cycle {cycle}: time outputs not zero in reset")

    def _compare_outputs(self, cycle, outputs, core):
        trace = self.trace
        misc = trace.misc[cycle]
        stream = trace.stream[cycle]
        self.checked["cycles"] += 1

        if not self.skip_clock:
            if trace.sys_time[cycle] != outputs.sys_time:
                self.error("sys_time_o", f"cycle {cycle}: {trace.sys_time[cycle]:#x}, expected {outputs.sys_time:#x}")
            if trace.ptp_time[cycle] != outputs.ptp_time:
                seen, expected = trace.ptp_time[cycle], outputs.ptp_time
                self.error("ptp_time_o", f"cycle {cycle}: {seen >> 30}.{seen & 0x3FFFFFFF:09d}, "
                           f"expected {expected >> 30}.{expected & 0x3FFFFFFF:09d}")
            for name, bit, value in (("pps_o", tb.MISC_PPS, outputs.pps), ("perout_o", tb.MISC_PEROUT, outputs.perout),
                                     ("ptp_step_o", tb.MISC_STEP, outputs.step)):
                if misc >> bit & 1 != value:
                    self.error(name, f"cycle {cycle}: {misc >> bit & 1}, expected {value}")

        for port in range(trace.ports):
            ready = stream >> (tb.STREAM_TX_IN_READY + port) & 1
            if ready != outputs.in_ready[port]:
                self.error("tx_in tready", f"cycle {cycle} port {port}: {ready}, expected {outputs.in_ready[port]}")
            valid = stream >> (tb.STREAM_TX_OUT_VALID + port) & 1
            expected = outputs.tx_out[port]
            if valid != (expected is not None):
                self.error("tx_out tvalid", f"cycle {cycle} port {port}: {valid}, expected {int(expected is not None)}")
                continue
            if not valid:
                continue
            self.checked["tx beats"] += 1
            seen = trace.tx_out[cycle][port]
            if not self._same_beat(seen, expected):
                entry = core.tx[port].output
                egress = entry[1].egress if entry is not None and entry[1] is not None else None
                note = f", model egress {egress.sec}.{egress.ns:09d} + {egress.frac:#06x}/2^16" if egress else ""
                self.error("tx_out beat", f"cycle {cycle} port {port}: {self._beat_difference(seen, expected)}{note}")

    @staticmethod
    def _same_beat(seen, expected):
        if (seen.keep, seen.last, seen.user) != (expected.keep, expected.last, expected.user):
            return False
        if not expected.dont_care:
            return seen.data == expected.data
        return all(seen.data[index] == expected.data[index] for index in range(64)
                   if index not in expected.dont_care)

    @staticmethod
    def _beat_difference(seen, expected):
        if (seen.keep, seen.last, seen.user) != (expected.keep, expected.last, expected.user):
            return (f"keep/last/user {seen.keep:#x}/{seen.last}/{seen.user}, "
                    f"expected {expected.keep:#x}/{expected.last}/{expected.user}")
        bytes_differ = [index for index in range(64) if seen.data[index] != expected.data[index]
                        and index not in expected.dont_care]
        first = bytes_differ[0]
        return (f"bytes {bytes_differ[:12]} differ, byte {first} is {seen.data[first]:#04x}, "
                f"expected {expected.data[first]:#04x}")

    def _check_irq(self, irq_model):
        trace = self.trace
        for cycle in range(IRQ_GUARD, len(irq_model) - IRQ_GUARD):
            value = irq_model[cycle]
            if value is None:
                continue
            span = irq_model[cycle - IRQ_GUARD:cycle + IRQ_GUARD + 1]
            if any(item != value for item in span):
                continue
            self.checked["irq"] += 1
            seen = trace.misc[cycle] >> tb.MISC_IRQ & 1
            if seen != value:
                self.error("irq_o", f"cycle {cycle}: {seen}, expected {value} for {2 * IRQ_GUARD} cycles around")

    # =========================================================================
    # Reads
    # =========================================================================

    def _read(self, core, segment, item, window, values):
        issued, address, cycle, data, resp = item
        expected_resp = core.response(address)
        self.checked["read"] += 1
        if resp != expected_resp:
            self.error("read response", f"cycle {cycle}: read of {address:#06x} answered {resp}, expected {expected_resp}")
        word = address & 0xFFFC
        if word == r.RECORD_WORD0:
            self._record_head(core, segment, issued, cycle, data)
            return
        if r.RECORD_WORD0 < word < r.RECORD_WORD0 + 32:
            expected = record_words(segment.latch)[(word - r.RECORD_WORD0) // 4]
            if data != expected:
                self.error("record word", f"cycle {cycle}: word {(word - r.RECORD_WORD0) // 4} {data:#010x}, "
                           f"expected {expected:#010x}")
            return
        if self.skip_clock and word in CLOCK_STATE:
            return
        if self._drop_related(core, word):
            return
        window.append({"issued": issued, "end": cycle, "address": word, "data": data, "values": values})

    def _drop_related(self, core, word):
        """Reads that depend on the arbiter when records were dropped."""
        if not core.overloaded() and not any(core.records.drops) and not self._design_dropped(core):
            return False
        ports = core.ports
        drop_addresses = {r.port_counter(port, index) for port in range(ports) for index in (11, 12)}
        drop_addresses |= {r.core_counter(0), r.core_counter(1)}
        return word in drop_addresses or word in (r.RECORD_STATUS, r.IRQ_STATUS)

    def _design_dropped(self, core):
        return any(self.segments[-1].skipped.values()) if self.segments else False

    def _judge_read(self, entry):
        if entry["data"] not in entry["values"]:
            values = ", ".join(f"{value:#x}" for value in sorted(entry["values"]))
            self.error("read data", f"cycle {entry['end']}: {entry['address']:#06x} read {entry['data']:#x}, "
                       f"model had {values} from cycle {entry['issued']} to {entry['end'] + READ_SLACK}")

    # =========================================================================
    # Records
    # =========================================================================

    def _record_head(self, core, segment, issued, cycle, data):
        if not data >> 31 & 1:
            segment.latch = None
            core.records.latch = None
            if data != 0:
                self.error("record", f"cycle {cycle}: word 0 {data:#x} with VALID clear")
            if not core.overloaded():
                late = self._oldest_unread(core, segment, issued - RECORD_LATENCY)
                if late is not None:
                    self.error("record", f"cycle {cycle}: queue read empty while a record of source {late[0]} "
                               f"offered in cycle {late[1]} was never read")
            return
        source = data >> 20 & 3
        index = data >> 16 & 7
        if source > 2 or (source < 2 and index >= core.ports) or (source == 2 and index > 1):
            self.error("record", f"cycle {cycle}: word 0 {data:#x} names no source")
            return
        number = source_number(core.ports, source, index)
        produced = core.produced[number]
        start = segment.next[number]
        words = self._readout_words(cycle, data)
        candidates = [position for position in range(start, len(produced))
                      if all(record_words(produced[position])[k] == value for k, value in words.items())]
        if not candidates:
            near = [position for position in range(start, len(produced))
                    if record_words(produced[position])[0] == data]
            if near:
                expected = record_words(produced[near[0]])
                detail = ", ".join(f"word {k} {value:#010x} expected {expected[k]:#010x}"
                                   for k, value in sorted(words.items()) if expected[k] != value)
            else:
                detail = f"{len(produced) - start} unread, none with that word 0"
            self.error("record", f"cycle {cycle}: record of source {number} matches no unread record: {detail}")
            segment.latch = None
            return
        position = candidates[0]
        record = produced[position]
        segment.skipped[number] += position - start
        segment.next[number] = position + 1
        segment.read[number] += 1
        segment.latch = record
        self.checked["records"] += 1
        core.records.remove(record, produced[start:position])

    def _readout_words(self, cycle, data):
        """Word 0 and the words 1 to 7 read after it, up to the next read of word 0."""
        words = {0: data}
        for _, address, end, value, _ in self.trace.read_data:
            if end <= cycle:
                continue
            word = address & 0xFFFC
            if word == r.RECORD_WORD0:
                break
            if r.RECORD_WORD0 < word < r.RECORD_WORD0 + 32:
                words[(word - r.RECORD_WORD0) // 4] = value
        return words

    def _oldest_unread(self, core, segment, before):
        for number, produced in core.produced.items():
            position = segment.next[number]
            if position < len(produced) and core.offered_cycle[number][position] < before:
                return number, core.offered_cycle[number][position]
        return None

    def _check_records_final(self, segment):
        """Every record is read or counted as dropped, source by source."""
        core = segment.core
        counters = self._last_counter_reads(segment.first_cycle)
        for number in range(core.records.sources):
            produced = len(core.produced[number])
            unread = produced - segment.next[number]
            address = self._drop_counter_address(core, number)
            if address not in counters:
                continue
            dropped = counters[address]
            self.checked["drop balance"] += 1
            if dropped != segment.skipped[number] + unread:
                self.error("record drops", f"source {number}: {produced} produced, {segment.read[number]} read, "
                           f"{segment.skipped[number]} skipped and {unread} unread, drop counter {dropped}")
            if not core.overloaded() and dropped:
                self.error("record drops", f"source {number}: {dropped} dropped at a load of at most one "
                           f"record per cycle")

    def _drop_counter_address(self, core, number):
        ports = core.ports
        if number < ports:
            return r.port_counter(number, 11)
        if number < 2 * ports:
            return r.port_counter(number - ports, 12)
        return r.core_counter(number - 2 * ports)

    def _last_counter_reads(self, first_cycle):
        values = {}
        for issued, address, _, data, resp in self.trace.read_data:
            if issued >= first_cycle and resp == 0:
                values[address & 0xFFFC] = data
        return values

    # =========================================================================
    # Summary
    # =========================================================================

    def summary(self):
        checked = ", ".join(f"{count} {name}" for name, count in sorted(self.checked.items()))
        failed = ", ".join(f"{count} {name}" for name, count in sorted(self.kinds.items()))
        return f"checked {checked}" + (f"; failed {failed}" if failed else "")


CLOCK_STATE = (r.EPOCH, r.SNAP_SEC_HI, r.SNAP_SEC_LO, r.SNAP_NS, r.SNAP_FRAC, r.SNAP_SYS_HI,
               r.SNAP_SYS_MID, r.SNAP_SYS_FRAC, r.FREQ, r.PEROUT_CTRL)
