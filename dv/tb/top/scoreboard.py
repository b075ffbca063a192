# =============================================================================
# scoreboard.py : expected outputs from the model and invariant checks
# =============================================================================

from collections import defaultdict

import env  # noqa: F401  (puts the model on the path)

from sps_model import Block, Latencies
from sps_model.counters import Flow, FlowLeg, Global, Group, Rx
from sps_model.egress import rewrite
from sps_model.fixed import RATE_FRAC
from sps_model.merge import ACCEPT, DUPLICATE

from traffic import tshark_fields, write_capture

# A packet can be skipped only while its write is still in flight when the
# deadline of a later present packet passes (Section 17.1). Its write completes
# at most 2.3 us after its first beat: 69 ns of reception (33 beats), 1.5 us in
# the leg buffer behind the write stall that the buffer is sized to absorb, 69 ns
# for its own burst of up to 33 beats, the 500 ns write response of the slowest
# memory the tests program, and up to 160 ns of pipeline. A run
# that exceeds this fails. Below that bound the delivery check takes each
# packet's own write completion, in the block and in the model, and adds the
# playout pipeline from the write response to the evaluation, 0.1 us. A packet
# whose later write still falls that close to the earliest deadline of a later
# packet of its flow may leave or be discarded. Every other accepted packet
# must be delivered exactly as the model delivers it.
WRITE_BOUND_NS = 2_300
PLAYOUT_GUARD_NS = 100
MODEL_WRITE_NS = 200

# Write responses that complete a write (Section 3.4)
OKAY = 0
EXOKAY = 1
SUCCESS = (OKAY, EXOKAY)

# A packet counts as waiting in the scheduler once both its entry in the model
# and the departure of its flow's previous packet lie this far before the
# departure being checked. The block enters a packet up to about 45 cycles
# (94 ns) after the model does: the playout release, the eligibility test 10
# cycles after the release, 11 cycles to become extractable, and one entry
# per cycle when many flows are due together.
SCHEDULING_GUARD_NS = 250

# That lag differs from packet to packet by a few tens of ns, and so do the
# block's due dates against the model's. Due dates closer than this, but not
# equal, are not compared.
SCHEDULING_DUE_GUARD_NS = 50

# Equal due dates leave in entry order, and the datasheet leaves free the
# order in which packets of different flows released at the same time enter
# (Section 12.3). Entries closer than this in the model, the spread of the
# block's entry lag, count as released together, and their order is not
# compared.
SCHEDULING_ENTRY_GUARD_NS = 50


class Scoreboard:
    def __init__(self, env, config, flows, log):
        self.env = env
        self.config = config
        self.flows = {flow.flow: flow for flow in flows}
        self.log = log
        self.commands = []
        self.errors = []
        self.ready_cycle = 0
        self.model = None
        self.matched = defaultdict(list)
        self.late_launch_free = True
        self.removed = set()
        self.parsed = {}
        self.same_cycle_pairs = {}
        self.model_written = {}
        self.earlier_keys = {}

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error(text)

    def command(self, kind, flow):
        """Record a flow command at the current cycle."""
        self.commands.append((self.env.now(self.env.cycle), kind, flow))

    # =========================================================================
    # Model run
    # =========================================================================

    def run_model(self, keys=None, start_enabled=True, initial=None, events=()):
        """Run the shared model on the frames seen.

        initial maps a flow to the parameters, destination address and port it
        started with, where they changed later, and events holds timed
        software changes (time, kind, data): "remove_key" and "add_key" of a
        (leg, address, port, flow), "params" of a (flow, params), "enable" and
        "disable" of a flow.
        """
        model = Block(self.config, Latencies(write=MODEL_WRITE_NS, read=600))
        self.model_written = {}
        written = model._on_written

        def record_written(accepted):
            self.model_written[id(accepted)] = model.now
            written(accepted)

        model._on_written = record_written
        initial = initial or {}
        for flow in self.flows.values():
            params, rx_ip, rx_port = initial.get(flow.flow, (flow.params, flow.rx_ip, flow.rx_port))
            if (rx_ip, rx_port) != (flow.rx_ip, flow.rx_port):
                self.earlier_keys[(rx_ip, rx_port)] = flow.flow
            model.set_params(flow.flow, params)
            for leg in range(2):
                if keys is None or (leg, flow.flow) in keys:
                    model.add_key(leg, rx_ip, rx_port, flow.flow)
            if start_enabled:
                model.enable(flow.flow, 0)
        for time, kind, data in events:
            if kind in ("enable", "disable"):
                getattr(model, kind)(data, time)
            else:
                model._push(time, 0, "software", (kind, data))
        model._on_software = lambda change: self.software_change(model, *change)
        for time, kind, flow in self.commands:
            if kind == "disable":
                model.disable(flow, time)
            elif kind == "enable":
                model.enable(flow, time)
            elif kind == "remove_keys":
                model._push(time, 0, "remove_keys", flow)
        model._on_remove_keys = lambda flow: [model.remove_key(leg, self.flows[flow].rx_ip,
                                                                self.flows[flow].rx_port)
                                              for leg in range(2)]
        # The beats up to the first tlast after reset end count as one frame
        # that was in progress, so the first frame of each leg is not ready.
        first_seen = set()
        frames = []
        for frame in self.env.rx:
            if frame.first_cycle < self.ready_cycle or frame.leg not in first_seen:
                first_seen.add(frame.leg)
                model.counters.leg(Rx.NOT_READY, frame.leg)
                continue
            frames.append(frame)
        model.write_error = self.errored(self.env.aw)
        model.read_error = self.errored(self.env.ar)
        for frame, cycle in self.join_order(frames):
            model.frame(frame.leg, frame.data, frame.arrival, self.env.now(cycle), frame.mac_error,
                        tag=frame.last_cycle)
        model.run(self.env.now(self.env.cycle) + 10_000_000)
        self.model = model
        self.same_cycle_pairs = self.count_same_cycle_pairs(model)
        self.removed |= {(item.flow, item.ext) for item in model.read_failed}
        return model

    @staticmethod
    def software_change(model, kind, data):
        if kind == "remove_key":
            leg, rx_ip, rx_port, _ = data
            model.remove_key(leg, rx_ip, rx_port)
        elif kind == "add_key":
            model.add_key(*data)
        elif kind == "params":
            model.set_params(*data)
        else:
            raise ValueError(f"unknown software change {kind}")

    def errored(self, bursts):
        """Predicate on accepted packets whose burst was answered with an error."""
        base = self.config.buf_base
        pending = defaultdict(int)
        for burst in bursts:
            if burst.resp in (2, 3) and len(burst.data) >= 4:
                length = int.from_bytes(burst.data[2:4], "big")
                pending[((burst.address - base) // 2048, bytes(burst.data[:length]))] += 1

        def match(accepted):
            key = (accepted.slot, bytes(accepted.datagram))
            if pending[key]:
                pending[key] -= 1
                return True
            return False

        return match if pending else None

    # =========================================================================
    # Join order
    # =========================================================================

    def observed_writes(self):
        """Datagrams written to each flow's ring, in write order."""
        base = self.config.buf_base
        ring_of = {}
        for flow in self.flows.values():
            for slot in range(flow.params.ring_base, flow.params.ring_base + flow.params.ring_size):
                ring_of[slot] = flow.flow
        writes = defaultdict(list)
        for burst in self.env.aw:
            flow = ring_of.get((burst.address - base) // 2048)
            if flow is not None and len(burst.data) >= 4:
                length = int.from_bytes(burst.data[2:4], "big")
                writes[flow].append(bytes(burst.data[:length]))
        return writes

    def frame_flow(self, frame):
        from sps_model.parser import parse_frame
        if id(frame) in self.parsed:
            return self.parsed[id(frame)]
        self.parsed[id(frame)] = self._frame_flow(frame, parse_frame)
        return self.parsed[id(frame)]

    def _frame_flow(self, frame, parse_frame):
        descriptor, _ = parse_frame(frame.data, frame.leg, 0, frame.mac_error)
        if descriptor is None:
            return None, None
        for flow in self.flows.values():
            if (descriptor.dst_ip, descriptor.dst_port) == (flow.rx_ip, flow.rx_port):
                return flow.flow, descriptor.datagram
        # A flow whose key changed still owns the frames of its earlier keys
        flow = self.earlier_keys.get((descriptor.dst_ip, descriptor.dst_port))
        if flow is not None:
            return flow, descriptor.datagram
        return None, None

    def join_order(self, frames):
        """Frames in the order the lookup takes them, with the cycle of each.

        Each leg keeps the order of its frames, and across the legs the lookup
        may take either head after a stall or an idle cycle. The frames go in
        order of their last beats, except that the other leg's head is taken
        first when only that matches the next write seen for its flow.
        """
        writes = self.observed_writes()
        position = defaultdict(int)
        written = defaultdict(set)
        queues = [[frame for frame in frames if frame.leg == leg] for leg in range(2)]
        for queue in queues:
            queue.sort(key=lambda frame: frame.last_cycle)
        heads = [0, 0]
        cycle = 0
        order = []

        def writes_now(frame):
            flow, datagram = self.frame_flow(frame)
            if flow is None or datagram in written[flow]:
                return None
            while (position[flow] < len(writes[flow])
                   and writes[flow][position[flow]] in written[flow]):
                position[flow] += 1
            pending = writes[flow][position[flow]:]
            if datagram not in pending:
                return None
            return flow, datagram, pending[0] == datagram

        while heads[0] < len(queues[0]) or heads[1] < len(queues[1]):
            candidates = [leg for leg in range(2) if heads[leg] < len(queues[leg])]
            candidates.sort(key=lambda leg: (queues[leg][heads[leg]].last_cycle, leg))
            chosen = candidates[0]
            if len(candidates) == 2:
                first = writes_now(queues[candidates[0]][heads[candidates[0]]])
                second = writes_now(queues[candidates[1]][heads[candidates[1]]])
                if first is not None and not first[2] and second is not None and second[2]:
                    chosen = candidates[1]
            frame = queues[chosen][heads[chosen]]
            heads[chosen] += 1
            cycle = max(cycle, frame.last_cycle)
            order.append((frame, cycle))
            taken = writes_now(frame)
            if taken is not None and taken[2]:
                written[taken[0]].add(taken[1])
        return order

    @staticmethod
    def count_same_cycle_pairs(model):
        """Copies of one packet on both legs that ended in the same cycle, per flow."""
        pairs = defaultdict(int)
        outcomes = defaultdict(dict)
        for descriptor, decision, cycle in model.decisions:
            if decision.kind in (ACCEPT, DUPLICATE):
                outcomes[(decision.flow, decision.ext, cycle)][descriptor.leg] = decision.kind
        for (flow, _, _), legs in outcomes.items():
            if sorted(legs.values()) == sorted([ACCEPT, DUPLICATE]):
                pairs[flow] += 1
        return pairs

    # =========================================================================
    # Delivery
    # =========================================================================

    def flow_of(self, frame):
        data = frame.data
        offset = 18 if data[12:14] == b"\x81\x00" else 14
        ip = data[offset:]
        if len(ip) < 24:
            return None
        flow = int.from_bytes(ip[22:24], "big") - 20000
        return flow if flow in self.flows else None

    def check_delivery(self, guard_ns=PLAYOUT_GUARD_NS, required=True):
        model = self.model
        expected = defaultdict(list)
        for item in model.accepted:
            expected[item.flow].append(item)
        for items in expected.values():
            first = items[0].ext
            items.sort(key=lambda item: (item.ext - first) & 0xFFFFFFFF)
        positions = defaultdict(int)
        for frame in self.env.tx:
            flow = self.flow_of(frame)
            if flow is None:
                self.error(f"transmitted frame of no flow at cycle {frame.first_cycle}")
                continue
            items = expected[flow]
            position = positions[flow]
            params = self.flows[flow].params
            while position < len(items) and rewrite(items[position].datagram, params) != frame.data:
                position += 1
            if position == len(items):
                self.error(f"flow {flow}: frame at cycle {frame.first_cycle} is not the next "
                           f"accepted packet (duplicate, out of order, or never accepted)")
                continue
            self.matched[flow].append((items[position], frame))
            positions[flow] = position + 1

        if not required:
            return
        written = self.check_write_bound()
        sent = {(item.flow, item.ext) for items in self.matched.values() for item, _ in items}
        wanted = {(item.flow, item.ext) for item in model.sent}
        close = defaultdict(int)
        checked = 0
        for flow, items in expected.items():
            # Earliest deadline among the later packets of the flow
            later = [None] * len(items)
            earliest = None
            for index in range(len(items) - 1, -1, -1):
                later[index] = earliest
                deadline = items[index].deadline
                if deadline is not None and (earliest is None or deadline < earliest):
                    earliest = deadline
            for item, passed in zip(items, later):
                key = (flow, item.ext)
                if key in self.removed:
                    continue
                done = max(written.get(id(item), item.arrival + WRITE_BOUND_NS),
                           self.model_written.get(id(item), item.arrival))
                if passed is not None and done + guard_ns > passed:
                    close[flow] += 1
                    continue
                checked += 1
                if key in wanted and key not in sent:
                    self.error(f"flow {flow}: ext {item.ext} (seq {item.seq}) accepted at "
                               f"{item.arrival} with deadline {item.deadline} never transmitted")
                elif key in sent and key not in wanted:
                    self.error(f"flow {flow}: ext {item.ext} (seq {item.seq}) accepted at "
                               f"{item.arrival} with deadline {item.deadline} transmitted, "
                               f"the model discards it")
        for flow, count in sorted(close.items()):
            self.log.info("flow %d: %d accepted packets were written within %d ns of a later "
                          "packet's deadline and may leave or be discarded", flow, count, guard_ns)
        if sum(close.values()) and not checked:
            self.error(f"delivery check empty: all {sum(close.values())} accepted packets were "
                       f"written too close to a later deadline, so DELAY leaves nothing to check")

    def check_write_bound(self):
        """Arrival to write completion of each accepted packet, the premise of the margin.

        Returns the write completion time of each accepted packet, by the id
        of its model item.
        """
        base = self.config.buf_base
        done = defaultdict(list)
        for burst in self.env.aw:
            if burst.done_cycle is not None and len(burst.data) >= 4:
                length = int.from_bytes(burst.data[2:4], "big")
                key = ((burst.address - base) // 2048, bytes(burst.data[:length]))
                done[key].append(self.env.now(burst.done_cycle))
        worst = 0
        written = {}
        for item in self.model.accepted:
            times = done.get((item.slot, bytes(item.datagram)))
            if not times:
                continue
            written[id(item)] = times.pop(0)
            latency = written[id(item)] - item.arrival
            worst = max(worst, latency)
            if latency > WRITE_BOUND_NS:
                self.error(f"flow {item.flow}: ext {item.ext} written {latency} ns after its "
                           f"arrival, beyond the {WRITE_BOUND_NS} ns the delivery margin assumes")
        self.log.info("arrival to write completion: at most %d ns", worst)
        return written

    def check_deadlines(self, latency):
        """No frame leaves before its deadline plus the egress hold."""
        for flow, pairs in self.matched.items():
            for item, frame in pairs:
                if item.deadline is not None and frame.now < item.deadline + latency:
                    self.error(f"flow {flow}: ext {item.ext} launched at {frame.now} before "
                               f"deadline {item.deadline}")

    # =========================================================================
    # Scheduling order
    # =========================================================================

    def check_scheduling(self, guard_ns=SCHEDULING_GUARD_NS, due_guard_ns=SCHEDULING_DUE_GUARD_NS,
                         entry_guard_ns=SCHEDULING_ENTRY_GUARD_NS):
        """Each departure against the model's EDD keys of the packets waiting.

        The departure time is taken from the launch, which the egress hold
        places exactly EGRESS_LATENCY after it while no launch is late.
        Returns the number of waiting packets that each rule put behind a
        departure (class, due date, and entry order among equal due dates),
        the number of pairs left out as too close, and the pairs of equal due
        dates released together, whose order is free, with how many of them
        left in flow number order.
        """
        latency = self.config.egress_latency
        assert latency, "departure times are taken from the egress hold"
        keys = {(item.flow, item.ext): item for item in self.model.sent}
        departures = []
        for flow, pairs in self.matched.items():
            for item, frame in pairs:
                model = keys.get((flow, item.ext))
                if model is not None:
                    departures.append((frame.first_cycle, frame.now - latency, flow, model))
        departures.sort(key=lambda entry: entry[0])

        previous = {}
        behind = {}
        for _, adt, flow, model in departures:
            if flow in previous:
                behind[(flow, model.ext)] = previous[flow]
            previous[flow] = adt

        counts = {"class": 0, "due": 0, "entry": 0, "close": 0, "together": 0, "flow_order": 0}
        for index, (_, adt, flow, model) in enumerate(departures):
            key = (model.class_two, model.due, model.stamp)
            for _, _, other_flow, other in departures[index + 1:]:
                waiting = max(other.entry, behind.get((other_flow, other.ext), other.entry))
                if waiting + guard_ns > adt:
                    continue
                other_key = (other.class_two, other.due, other.stamp)
                gap = abs(other.due - model.due)
                together = abs(other.entry - model.entry) < entry_guard_ns
                if other.class_two == model.class_two and 0 < gap < due_guard_ns:
                    counts["close"] += 1
                elif other.class_two == model.class_two and gap == 0 and together:
                    counts["together"] += 1
                    counts["flow_order"] += int(flow < other_flow)
                elif other_key < key:
                    self.error(f"departure at {adt}: flow {flow} ext {model.ext} (class "
                               f"{model.class_two + 1}, due {model.due}, entry {model.entry}) left "
                               f"before flow {other_flow} ext {other.ext} (class "
                               f"{other.class_two + 1}, due {other.due}, entry {other.entry})")
                elif other.class_two != model.class_two:
                    counts["class"] += 1
                elif other.due != model.due:
                    counts["due"] += 1
                else:
                    counts["entry"] += 1
        return counts

    # =========================================================================
    # Content
    # =========================================================================

    def check_capture(self, path):
        write_capture(path, self.env.tx)
        ports = [flow.params.dst_port for flow in self.flows.values()]
        decoded = tshark_fields(path, ports)
        if len(decoded) != len(self.env.tx):
            self.error(f"tshark decoded {len(decoded)} of {len(self.env.tx)} frames")
        for fields, frame in zip(decoded, self.env.tx):
            flow = self.flow_of(frame)
            if flow is None:
                continue
            params = self.flows[flow].params
            checks = {
                "ip.checksum.status": "1",
                "ip.dst": ".".join(str(params.dst_ip >> s & 0xFF) for s in (24, 16, 8, 0)),
                "udp.srcport": str(params.src_port),
                "ip.dsfield.dscp": str(params.dscp),
                "rtp.ssrc": f"0x{params.ssrc:08x}",
            }
            if fields.get("udp.checksum.status") not in ("1", None):
                self.error(f"flow {flow}: UDP checksum status {fields.get('udp.checksum.status')}")
            for name, value in checks.items():
                if fields.get(name) != value:
                    self.error(f"flow {flow}: {name} {fields.get(name)} instead of {value}")

    # =========================================================================
    # Packet memory
    # =========================================================================

    def check_memory(self):
        base = self.config.buf_base
        model = self.model
        expected = defaultdict(list)
        for item in model.accepted:
            expected[item.flow].append(item)
        seen = defaultdict(list)
        ring_of = {}
        for flow in self.flows.values():
            for slot in range(flow.params.ring_base, flow.params.ring_base + flow.params.ring_size):
                ring_of[slot] = flow.flow

        # Writes
        for burst in self.env.aw:
            offset = burst.address - base
            if offset % 2048:
                self.error(f"write at {burst.address:#x} not at a slot start")
                continue
            slot = offset // 2048
            length = int.from_bytes(burst.data[2:4], "big") if len(burst.data) >= 4 else 0
            flow = ring_of.get(slot)
            if flow is None:
                self.error(f"write to slot {slot} outside every ring")
                continue
            if burst.beats != -(-length // 64):
                self.error(f"slot {slot}: {burst.beats} beats for datagram length {length}")
            strobes = burst.strobes
            if strobes and strobes[-1] != (1 << (length - 64 * (burst.beats - 1))) - 1:
                self.error(f"slot {slot}: last strobes {strobes[-1]:#x} for length {length}")
            if any(strobe != (1 << 64) - 1 for strobe in strobes[:-1]):
                self.error(f"slot {slot}: partial strobes before the last beat")
            seen[flow].append((slot, burst.data[:length]))
        for flow, items in expected.items():
            observed = seen.get(flow, [])
            wanted = [(item.slot, item.datagram) for item in items]
            if observed[:len(wanted)] != wanted[:len(observed)] or len(observed) != len(wanted):
                index = self._first_difference(observed, wanted)

                def around(writes):
                    return [(slot, int.from_bytes(data[30:32], "big"))
                            for slot, data in writes[max(0, index - 2):index + 3]]

                self.error(f"flow {flow}: {len(observed)} writes seen, {len(wanted)} expected, "
                           f"first difference at {index}: (slot, seq) seen {around(observed)}, "
                           f"expected {around(wanted)}")

        # Reads only after a completed write since the previous read
        events = []
        for burst in self.env.aw:
            if burst.resp in SUCCESS and burst.done_cycle is not None:
                events.append((burst.done_cycle, 0, (burst.address - base) // 2048))
        for burst in self.env.ar:
            events.append((burst.cycle, 1, (burst.address - base) // 2048))
        fresh = set()
        for cycle, kind, slot in sorted(events):
            if kind == 0:
                fresh.add(slot)
            elif slot not in fresh:
                self.error(f"cycle {cycle}: slot {slot} read without a completed write")
            else:
                fresh.discard(slot)

        # Each read belongs to the ring of the flow transmitted from it
        readable = [burst for burst in self.env.ar if burst.resp in SUCCESS + (None,)]
        for burst, frame in zip(readable, self.env.tx):
            slot = (burst.address - base) // 2048
            flow = self.flow_of(frame)
            if flow is not None and ring_of.get(slot) != flow:
                self.error(f"flow {flow} transmitted from slot {slot} outside its ring")

    @staticmethod
    def _first_difference(observed, wanted):
        for index, (a, b) in enumerate(zip(observed, wanted)):
            if a != b:
                return index
        return min(len(observed), len(wanted))

    # =========================================================================
    # Conformance at the port
    # =========================================================================

    def check_port_conformance(self, slack=2):
        """GCRA(X,0) and GCRA(T,tau) of each flow at the launch times."""
        by_flow = defaultdict(list)
        for frame in self.env.tx:
            flow = self.flow_of(frame)
            if flow is not None:
                by_flow[flow].append((frame.now, len(frame.data)))
        for flow, launches in by_flow.items():
            params = self.flows[flow].params
            tat = None
            last = None
            for time, length in launches:
                time_fx = time << RATE_FRAC
                if last is not None:
                    spacing = (last[0] << RATE_FRAC) + last[1] * params.rate_x
                    if time_fx + (slack << RATE_FRAC) < spacing:
                        self.error(f"flow {flow}: launch at {time} breaks GCRA(X,0)")
                    if time_fx + (slack << RATE_FRAC) < tat - (params.tau << RATE_FRAC):
                        self.error(f"flow {flow}: launch at {time} breaks GCRA(T,tau)")
                tat = time_fx if tat is None else max(time_fx, tat)
                tat += length * params.rate_t
                last = (time, length)

    # =========================================================================
    # Counters
    # =========================================================================

    async def check_counters(self, registers, legs=(0, 1), exact_flow_leg=True):
        model = self.model
        wanted = []
        for leg in legs:
            for index in Rx:
                if index in (Rx.BUF_OVERFLOW, Rx.DESC_OVERFLOW):
                    continue
                wanted.append((Group.LEG, index, leg, 0))
        for flow in self.flows:
            if exact_flow_leg:
                for leg in legs:
                    for index in FlowLeg:
                        wanted.append((Group.FLOW_LEG, index, leg, flow))
            for index in (Flow.RESYNC, Flow.TS_JUMP, Flow.FLUSHED):
                wanted.append((Group.FLOW, index, 0, flow))
        seen = {}
        for group, index, leg, flow in wanted:
            value = await registers.counter(group, index, leg, flow)
            seen[(group, index, leg, flow)] = value
            expect = model.counters.get(group, index, leg, flow)
            if (group == Group.FLOW_LEG and index in (FlowLeg.ACCEPTED, FlowLeg.DUPLICATE)
                    and self.same_cycle_pairs.get(flow)):
                continue
            if value != expect:
                self.error(f"counter {Group(group).name}/{index.name} leg {leg} flow {flow}: "
                           f"{value} instead of {expect}")

        # Copies of one packet that ended in the same cycle on both legs may be
        # taken in either order, which moves one count between ACCEPTED and
        # DUPLICATE of the two legs.
        for flow, pairs in self.same_cycle_pairs.items():
            if not exact_flow_leg or not pairs:
                continue
            counts = {}
            for leg in legs:
                for index in (FlowLeg.ACCEPTED, FlowLeg.DUPLICATE):
                    counts[(index, leg)] = (seen[(Group.FLOW_LEG, index, leg, flow)]
                                            - model.counters.get(Group.FLOW_LEG, index, leg, flow))
            moved = counts[(FlowLeg.ACCEPTED, 0)]
            consistent = (abs(moved) <= pairs
                          and counts[(FlowLeg.ACCEPTED, 1)] == -moved
                          and counts[(FlowLeg.DUPLICATE, 0)] == -moved
                          and counts[(FlowLeg.DUPLICATE, 1)] == moved)
            if not consistent:
                self.error(f"flow {flow}: ACCEPTED/DUPLICATE per leg differ from the model by "
                           f"{counts}, more than {pairs} same-cycle copies allow")

        # Transmit counters follow what the port saw
        packets = defaultdict(int)
        octets = defaultdict(int)
        for frame in self.env.tx:
            flow = self.flow_of(frame)
            if flow is not None:
                packets[flow] += 1
                octets[flow] += len(frame.data)
        for flow in self.flows:
            value = await registers.counter(Group.FLOW, Flow.TX_PACKETS, 0, flow)
            if value != packets[flow]:
                self.error(f"flow {flow}: FC_TX_PACKETS {value}, port saw {packets[flow]}")
            value = await registers.counter(Group.FLOW, Flow.TX_BYTES, 0, flow)
            if value != octets[flow]:
                self.error(f"flow {flow}: FC_TX_BYTES {value}, port saw {octets[flow]}")

    def finish(self):
        for violation in self.env.violations:
            self.error(violation)
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}"


# =============================================================================
# Scenario runner
# =============================================================================

async def run_schedule(env, schedule, drain_ns=8_000):
    """Play a schedule and wait until the block has drained."""
    await env.play(schedule)
    await env.wait_cycles(drain_ns * 12 // 25)


async def check_all(env, scoreboard, registers, capture=None, conformance=True, counters=True,
                    required=True):
    scoreboard.run_model()
    scoreboard.check_delivery(required=required)
    scoreboard.check_memory()
    if capture is not None:
        scoreboard.check_capture(capture)
    if conformance:
        scoreboard.check_port_conformance()
    if counters:
        await scoreboard.check_counters(registers)
    scoreboard.finish()
