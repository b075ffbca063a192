# =============================================================================
# merge_env.py : drivers, monitors and scoreboard for sps_merge
# =============================================================================

import random
from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from merge_model import SharedMerge
from merge_ref import CMD_DISABLE, CMD_ENABLE, DEC_ACCEPT, DEC_COMMAND, Count, Decision, MergeRef, Packet

CLOCK_PS = 2083
DEC_QUEUE_DEPTH = 32
DECISION_LATENCY = 10
CLAIMED_LATENCY = 12

# =============================================================================
# Port layouts, most significant field first
# =============================================================================

LK_EVENT = [("kind", 2), ("hit", 1), ("flow", 9), ("cmd", 2), ("leg", 1), ("dst_ip", 32),
            ("dst_port", 16), ("seq", 16), ("timestamp", 32), ("ssrc", 32), ("length", 12),
            ("buf_ptr", 9), ("arrival", 64)]
FREE = [("flow", 9), ("ext_seq", 32), ("slot", 14), ("word", 1), ("mask", 64), ("advance", 1)]
DECISION = [("kind", 2), ("cmd", 2), ("leg", 1), ("buf_ptr", 9), ("length", 12), ("flow", 9),
            ("ext_seq", 32), ("slot", 14), ("timestamp", 32), ("arrival", 64), ("start", 1),
            ("resync", 1)]
COUNT = [("flow", 9), ("leg", 1), ("received", 1), ("accepted", 1), ("duplicate", 1), ("late", 1),
         ("too_far", 1), ("overrun", 1), ("stale", 1), ("out_of_order", 1), ("lost", 16),
         ("resync", 1), ("disabled", 1)]
CONFIG = [("rx_enable", 1), ("buf_base", 48), ("port_rate", 46), ("port_overhead", 8),
          ("egress_latency", 16), ("resync_k", 4), ("stale_window", 32), ("leg_holdoff", 32),
          ("map_limit", 32)]
PARAMS = [("ring_base", 14), ("ring_log", 4), ("other", 469)]

LK_PACKET = 0
LK_COMMAND = 1

EGRESS = 0
PLAYOUT = 1
SHAPER = 2


def pack(layout, **values):
    word = 0
    for name, width in layout:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


def checked_fields(dec, cnt):
    """Decision and count fields that the scoreboard compares."""
    fields = dict(kind=dec.kind)
    if dec.kind == DEC_ACCEPT:
        fields.update(ext=dec.ext, slot=dec.slot, start=bool(dec.start), resync=bool(dec.resync))
    fields.update({name: int(getattr(cnt, name)) for name, _ in COUNT})
    return fields


# =============================================================================
# Records
# =============================================================================


@dataclass
class Free:
    flow: int
    ext: int = 0
    slot: int = 0
    advance: bool = True
    word: bool = False
    mask: int = 0


@dataclass
class Result:
    """One admitted lookup event with what the model expects and the unit gave."""
    item: object
    now: int
    cycle: int
    expected: Decision
    expected_count: Count = None
    decision: dict = None
    count: dict = None
    latency: int = None


class MergeEnv:
    """Cycle-level harness: drives every port at the falling edge and samples
    after the inputs settle, so ready is seen for the inputs of this cycle."""

    def __init__(self, dut, seed=1, resync_k=2, stale_window=10_000_000, leg_holdoff=1_000_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = SharedMerge(resync_k, stale_window, leg_holdoff)
        self.designer = MergeRef(resync_k, stale_window, leg_holdoff)
        self.cfg = dict(resync_k=resync_k, stale_window=stale_window, leg_holdoff=leg_holdoff)
        self.now = 5_000_000_000
        self.cycle = 0
        self.events = deque()
        self.frees = [deque(), deque(), deque()]
        self.presented = None
        self.presented_free = [None, None, None]
        self.pending = deque()
        self.results = []
        self.releases = []
        self.writer_queue = 0
        self.pop_chance = 1.0
        self.free_chance = 1.0
        self.auto_free = None
        self.auto_free_flows = set()
        self.scheduled = []
        self.claimed_slots = {}
        self.claimed_checks = deque()
        self.errors = []
        self.running = False
        self.max_latency = 0
        self.min_latency = None
        self.credit_stalls = 0
        self.config_dirty = False
        self.free_waits = [0, 0, 0]

    # =========================================================================
    # Start
    # =========================================================================

    async def start(self, ring_params=()):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        self._idle_inputs()
        self.apply_config()
        clock = Clock(dut.clk_i, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2)
        clock.start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(600):
            await RisingEdge(dut.clk_i)
            if int(dut.init_done_o.value):
                break
        assert int(dut.init_done_o.value), "init_done_o never rose"
        await FallingEdge(dut.clk_i)
        for flow, base, log in ring_params:
            await self.set_ring(flow, base, log)
        self.running = True

    def _idle_inputs(self):
        dut = self.dut
        dut.now_i.value = self.now
        dut.event_valid_i.value = 0
        dut.event_i.value = 0
        for name in ("egress", "playout", "shaper"):
            getattr(dut, f"free_{name}_valid_i").value = 0
            getattr(dut, f"free_{name}_i").value = 0
        dut.dec_credit_i.value = 0
        dut.param_valid_i.value = 0
        dut.param_flow_i.value = 0
        dut.param_i.value = 0

    def write_config(self):
        """Apply self.cfg at the next falling edge."""
        self.config_dirty = True

    def apply_config(self):
        self.config_dirty = False
        self.free_waits = [0, 0, 0]
        self.dut.cfg_i.value = pack(CONFIG, **self.cfg)
        for reference in (self.model, self.designer):
            reference.resync_k = self.cfg["resync_k"]
            reference.stale_window = self.cfg["stale_window"]
            reference.leg_holdoff = self.cfg["leg_holdoff"]

    async def set_ring(self, flow, base, log):
        """Write a flow's ring while the event stream is idle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.param_valid_i.value = 1
        dut.param_flow_i.value = flow
        dut.param_i.value = pack(PARAMS, ring_base=base, ring_log=log)
        await FallingEdge(dut.clk_i)
        dut.param_valid_i.value = 0
        self.model.set_ring(flow, base, log)
        self.designer.set_ring(flow, base, log)

    # =========================================================================
    # Stimulus
    # =========================================================================

    def send(self, flow, leg, seq, ssrc, gap=0, hit=True, **extra):
        pkt = Packet(flow=flow, leg=leg, seq=seq & 0xFFFF, ssrc=ssrc, hit=hit,
                     timestamp=extra.get("timestamp", self.rng.getrandbits(32)),
                     length=extra.get("length", self.rng.randint(40, 2048)),
                     buf_ptr=extra.get("buf_ptr", self.rng.getrandbits(9)),
                     arrival=extra.get("arrival"))
        self.events.append((gap, pkt))
        return pkt

    def command(self, flow, cmd, gap=0):
        self.events.append((gap, ("command", flow, cmd)))

    def enable(self, flow, gap=0):
        self.command(flow, CMD_ENABLE, gap)

    def disable(self, flow, gap=0):
        self.command(flow, CMD_DISABLE, gap)

    def idle(self, cycles):
        self.events.append((cycles, None))

    def free(self, source, free):
        self.frees[source].append(free)

    # =========================================================================
    # Cycle loop
    # =========================================================================

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self._cycle()

    async def drain(self, limit=200_000, extra=40):
        """Run until every queue is empty and every decision has come back."""
        for _ in range(limit):
            busy = (self.events or self.presented is not None or any(self.frees)
                    or any(f is not None for f in self.presented_free) or self.pending
                    or self.scheduled or self.writer_queue)
            if not busy:
                break
            await self._cycle()
        else:
            raise AssertionError(
                f"merge did not drain: events {len(self.events)}, presented {self.presented}, "
                f"frees {[len(f) for f in self.frees]}, offered {self.presented_free}, "
                f"pending {len(self.pending)}, scheduled {len(self.scheduled)}, "
                f"writer queue {self.writer_queue}; " + "; ".join(self.errors[:5]))
        await self.run_cycles(extra)
        self.check_errors()

    def check_errors(self):
        if self.errors:
            raise AssertionError("\n".join(self.errors[:20]))

    async def _cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.now += 3 if self.cycle % 12 == 0 else 2
        dut.now_i.value = self.now
        if self.config_dirty:
            self.apply_config()
        self._drive_event()
        self._drive_frees()
        popped = self.writer_queue > 0 and self.rng.random() < self.pop_chance
        dut.dec_credit_i.value = int(popped)

        await ReadOnly()
        self._sample(popped)

    def _drive_event(self):
        dut = self.dut
        if self.presented is None:
            while self.events:
                gap, item = self.events[0]
                if gap > 0:
                    self.events[0] = (gap - 1, item)
                    break
                self.events.popleft()
                if item is not None:
                    if isinstance(item, Packet) and item.arrival is None:
                        item.arrival = self.now
                    self.presented = item
                    break
        if self.presented is None:
            dut.event_valid_i.value = 0
            return
        item = self.presented
        if isinstance(item, Packet):
            word = pack(LK_EVENT, kind=LK_PACKET, hit=int(item.hit), flow=item.flow, leg=item.leg,
                        seq=item.seq, ssrc=item.ssrc, timestamp=item.timestamp,
                        length=item.length, buf_ptr=item.buf_ptr, arrival=item.arrival,
                        dst_ip=0x0A000001, dst_port=5004)
        else:
            _, flow, cmd = item
            word = pack(LK_EVENT, kind=LK_COMMAND, hit=1, flow=flow, cmd=cmd)
        dut.event_i.value = word
        dut.event_valid_i.value = 1

    def _drive_frees(self):
        dut = self.dut
        self._release_scheduled()
        for source, name in enumerate(("egress", "playout", "shaper")):
            if self.presented_free[source] is None and self.frees[source]:
                if self.rng.random() < self.free_chance:
                    self.presented_free[source] = self.frees[source].popleft()
            item = self.presented_free[source]
            valid = getattr(dut, f"free_{name}_valid_i")
            if item is None:
                valid.value = 0
                continue
            getattr(dut, f"free_{name}_i").value = pack(
                FREE, flow=item.flow, ext_seq=item.ext & 0xFFFFFFFF, slot=item.slot,
                word=int(item.word), mask=item.mask, advance=int(item.advance))
            valid.value = 1

    def _sample(self, popped):
        dut = self.dut
        if popped:
            self.writer_queue -= 1

        # Admission
        taken = 0
        if self.presented is not None and int(dut.event_ready_o.value):
            taken += 1
            self._admit(self.presented)
            self.presented = None
        elif self.presented is not None:
            self.credit_stalls += 1
        readies = [int(dut.free_egress_ready_o.value), int(dut.free_playout_ready_o.value),
                   int(dut.free_shaper_ready_o.value)]
        offered = [f is not None for f in self.presented_free]
        granted = None
        for source in range(3):
            if offered[source] and readies[source]:
                taken += 1
                granted = source
                self._admit_free(self.presented_free[source])
                self.presented_free[source] = None

        # Round robin: a waiting release is served within two other grants
        if granted is not None:
            for source in range(3):
                if source == granted or not offered[source]:
                    self.free_waits[source] = 0
                else:
                    self.free_waits[source] += 1
                    if self.free_waits[source] > 2:
                        self.errors.append(f"cycle {self.cycle}: release {source} passed over")
        if taken > 1:
            self.errors.append(f"cycle {self.cycle}: {taken} events admitted at once")
        if any(offered) and taken == 0 and int(dut.init_done_o.value):
            self.errors.append(f"cycle {self.cycle}: a release was offered and none was taken")

        # Decisions and counts
        if int(dut.dec_valid_o.value):
            self.writer_queue += 1
            if self.writer_queue > DEC_QUEUE_DEPTH:
                self.errors.append(f"cycle {self.cycle}: decision queue overflow")
            self._check_decision(unpack(DECISION, int(dut.dec_o.value)),
                                 unpack(COUNT, int(dut.cnt_o.value)) if int(dut.cnt_valid_o.value) else None)
        elif int(dut.cnt_valid_o.value):
            self.errors.append(f"cycle {self.cycle}: count without a decision")

        # Claimed flags
        claimed = None
        while self.claimed_checks and self.claimed_checks[0][0] <= self.cycle:
            _, flow, expect = self.claimed_checks.popleft()
            if claimed is None:
                claimed = int(dut.claimed_o.value)
            if (claimed >> flow & 1) != expect:
                self.errors.append(f"cycle {self.cycle}: claimed_o[{flow}] is {claimed >> flow & 1}")

    # =========================================================================
    # Scoreboard
    # =========================================================================

    def _admit(self, item):
        if isinstance(item, Packet):
            dec, cnt = self.model.packet(item, item.arrival, self.cycle)
            second = checked_fields(*self.designer.packet(item, item.arrival, self.cycle))
            if second != checked_fields(dec, cnt):
                self.errors.append(f"cycle {self.cycle}, event {item}: the block model gives "
                                   f"{checked_fields(dec, cnt)}, the unit reference {second}")
            result = Result(item, self.now, self.cycle, dec, cnt)
            flow = item.flow if item.hit else None
        else:
            _, flow, cmd = item
            dec = self.model.command(flow, cmd)
            self.designer.command(flow, cmd)
            result = Result(item, self.now, self.cycle, dec)
        self.pending.append(result)
        self.results.append(result)
        if flow is not None:
            self.claimed_checks.append((self.cycle + CLAIMED_LATENCY, flow,
                                        int(self.model.claimed_count[flow] != 0)))

    def _admit_free(self, free):
        self.releases.append((self.cycle, free))
        self.model.free(free.flow, free.ext, free.slot, free.advance, free.word, free.mask,
                        self.cycle)
        self.designer.free(free.flow, free.ext, free.slot, free.advance, free.word, free.mask,
                           self.cycle)
        slots = self.claimed_slots.setdefault(free.flow, set())
        if free.word:
            for bit in range(64):
                if free.mask >> bit & 1:
                    slots.discard((free.slot & ~63) + bit)
        else:
            slots.discard(free.slot)
        self.claimed_checks.append((self.cycle + CLAIMED_LATENCY, free.flow,
                                    int(self.model.claimed_count[free.flow] != 0)))

    def _check_decision(self, dec, cnt):
        if not self.pending:
            self.errors.append(f"cycle {self.cycle}: decision without an admitted event")
            return
        result = self.pending.popleft()
        result.decision = dec
        result.count = cnt
        result.latency = self.cycle - result.cycle
        self.max_latency = max(self.max_latency, result.latency)
        self.min_latency = result.latency if self.min_latency is None else min(self.min_latency, result.latency)
        exp = result.expected
        where = f"cycle {self.cycle}, event {result.item}"
        got = dict(kind=dec["kind"], flow=dec["flow"])
        want = dict(kind=exp.kind, flow=exp.flow)
        if exp.kind == DEC_COMMAND:
            got["cmd"] = dec["cmd"]
            want["cmd"] = exp.cmd
        else:
            for name, value in (("leg", exp.leg), ("buf_ptr", exp.buf_ptr), ("length", exp.length),
                                ("timestamp", exp.timestamp), ("arrival", exp.arrival)):
                got[name] = dec[name]
                want[name] = value
            if exp.kind == DEC_ACCEPT:
                for name, value in (("ext_seq", exp.ext), ("slot", exp.slot),
                                    ("start", int(exp.start)), ("resync", int(exp.resync))):
                    got[name] = dec[name]
                    want[name] = value
        if got != want:
            self.errors.append(f"{where}: decision {got}, expected {want}")

        if exp.kind == DEC_COMMAND:
            if cnt is not None:
                self.errors.append(f"{where}: count for a command")
            return
        if cnt is None:
            self.errors.append(f"{where}: no count for a packet")
            return
        want_cnt = {name: int(getattr(result.expected_count, name)) for name, _ in COUNT}
        if want_cnt != cnt:
            diff = {k: (cnt[k], want_cnt[k]) for k in cnt if cnt[k] != want_cnt[k]}
            self.errors.append(f"{where}: count differs (got, expected) {diff}")

        if exp.kind == DEC_ACCEPT and dec["kind"] == DEC_ACCEPT:
            self.claimed_slots.setdefault(exp.flow, set()).add(dec["slot"])
            if self.auto_free is not None and exp.flow in self.auto_free_flows:
                self.auto_free(self, exp.flow, dec)

    # =========================================================================
    # Releases
    # =========================================================================

    def schedule_free(self, delay, source, free):
        self.scheduled.append((self.cycle + delay, source, free))

    def _release_scheduled(self):
        if not self.scheduled:
            return
        keep = []
        for due, source, free in self.scheduled:
            if due <= self.cycle:
                self.frees[source].append(free)
            else:
                keep.append((due, source, free))
        self.scheduled = keep

    def flush(self, flow):
        """Release every claimed slot of a flow by word, as the playout does."""
        words = {}
        for slot in sorted(self.claimed_slots.get(flow, ())):
            words[slot >> 6] = words.get(slot >> 6, 0) | 1 << (slot & 63)
        for word, mask in words.items():
            self.free(PLAYOUT, Free(flow, slot=word << 6, advance=False, word=True, mask=mask))

    def outcome(self, result):
        """Short name of an observed outcome."""
        cnt = result.count
        if result.decision["kind"] == DEC_COMMAND:
            return "command"
        for name in ("accepted", "duplicate", "overrun", "late", "too_far", "stale", "disabled"):
            if cnt[name]:
                return name
        return "candidate" if cnt["received"] else "miss"

    def queued_packets(self):
        """Index that the next packet sent will have in packet_results()."""
        waiting = sum(isinstance(item, Packet) for _, item in self.events)
        return len(self.packet_results()) + waiting + isinstance(self.presented, Packet)

    def packet_results(self):
        return [r for r in self.results if isinstance(r.item, Packet)]
