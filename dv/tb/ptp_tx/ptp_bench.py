# =============================================================================
# ptp_bench.py : cycle loop, stream drivers and checks of the PTP ports
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from ptp_port_ref import (BEAT_BYTES, IGNORE_REASONS, MSG_FIELDS, RECORD_FIELDS, PortCfg,
                          rx_events, stamp, tx_events, tx_output, unpack)

# Abort beat after reset: one byte of zero with tlast and tuser
ABORT_KEEP = 1
ABORT_DATA = 0

# Cycles from the last beat of a frame to its record, message and counts
RESULT_LATENCY = 3

# Cycles from an accepted input beat to its output on the transmit path
TX_LATENCY = 2


def beats_of(frame, error, rng, user_noise=False):
    """AXI4-Stream beats of a frame: byte 0 in bits 7:0, bytes past the end
    filled with noise that the design must ignore."""
    beats = []
    for start in range(0, len(frame), BEAT_BYTES):
        chunk = frame[start:start + BEAT_BYTES]
        last = start + BEAT_BYTES >= len(frame)
        noise = bytes(rng.randrange(256) for _ in range(BEAT_BYTES - len(chunk)))
        data = int.from_bytes(chunk + noise, "little")
        keep = (1 << len(chunk)) - 1
        user = error if last else (user_noise and rng.random() < 0.5)
        beats.append((data, keep, last, bool(user)))
    return beats


def beat_bytes(data, keep):
    count = bin(keep).count("1")
    return data.to_bytes(BEAT_BYTES, "little")[:count]


class Bench:
    """One loop per cycle: drive the inputs of cycle n after edge n, then
    sample every output of cycle n in the read-only phase."""

    def __init__(self, dut, seed, tod, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tod = tod
        self.max_cycles = max_cycles
        self.cycle = 0
        self.in_reset = {}
        self.cfg = PortCfg()
        self.cfg_log = {}
        self.index = 0
        self.frames = 0
        self.queue = deque()
        self.items = deque()
        self.reset_left = 4
        self.reset_cycles = 0
        self.reset_delay = None
        self.idle_left = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.set(Immediate(0))
        dut.clk_i.set(Immediate(0))
        dut.index_i.value = self.index
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())

    def tick_watchdog(self):
        if self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: test ran past {self.max_cycles} cycles")

    def next_items(self, busy):
        """Take plan items while no frame, idle gap or reset is in progress.
        A reset item counts its delay down while later frames go on, so it
        can cut a frame."""
        while not busy() and not self.reset_left and not self.idle_left and self.items:
            if self.items[0][0] == "reset" and self.reset_delay is not None:
                break
            item = self.items.popleft()
            if item[0] == "frame":
                _, frame, error, gap = item
                self.queue.extend(beats_of(frame, error, self.rng, user_noise=True))
                self.idle_left = gap
                self.frames += 1
            elif item[0] == "reset":
                self.reset_cycles, self.reset_delay = item[1], item[2]
            elif item[0] == "cfg":
                self.cfg = item[1]
            elif item[0] == "idle":
                self.idle_left = item[1]

    def count_reset(self):
        if self.reset_delay is not None:
            if self.reset_delay == 0:
                self.reset_left, self.reset_delay = self.reset_cycles, None
            else:
                self.reset_delay -= 1
        reset = self.reset_left > 0
        if reset:
            self.reset_left -= 1
        return reset

    def plan_done(self, busy):
        return (not busy() and not self.reset_left and not self.idle_left
                and self.reset_delay is None and not self.items)

    def drive_common(self, reset):
        dut = self.dut
        self.in_reset[self.cycle] = reset
        dut.rst_ni.value = 0 if reset else 1
        dut.time_next_i.value = self.tod[self.cycle + 1].pack()
        dut.cfg_i.value = self.cfg.pack()
        self.cfg_log[self.cycle] = self.cfg

    def read_events(self, extra):
        dut = self.dut
        events = {}
        if int(dut.record_valid_o.value):
            events["record"] = unpack(int(dut.record_o.value), RECORD_FIELDS)
        if int(dut.msg_valid_o.value):
            events["msg"] = unpack(int(dut.msg_o.value), MSG_FIELDS)
        for name in extra:
            value = int(getattr(dut, name + "_o").value)
            if name == "ignore":
                if value:
                    assert value & (value - 1) == 0, f"cycle {self.cycle}: ignore_o {value:#x} not one-hot"
                    reasons = list(IGNORE_REASONS)
                    events["ignore"] = reasons[len(reasons) - value.bit_length()]
            elif value:
                events[name] = 1
        return events


def compare_events(expected, observed, label, frames=None):
    """Both are maps of cycle to a map of event name to value. frames names
    the frame whose events are due in a cycle."""
    cycles = sorted(set(expected) | set(observed))
    for cycle in cycles:
        want = expected.get(cycle, {})
        got = observed.get(cycle, {})
        if want != got:
            frame = (frames or {}).get(cycle)
            shown = f" for frame {frame.hex()}" if frame is not None else ""
            near = {c: observed[c] for c in range(cycle - 4, cycle + 5) if c in observed}
            raise AssertionError(f"{label}: cycle {cycle}: events {got} expected {want}{shown}; "
                                 f"events seen nearby {near}")


# =============================================================================
# Receive tap
# =============================================================================

class RxBench(Bench):
    """Frames on a receive tap, with gaps, resets and configuration phases."""

    def __init__(self, dut, seed, tod, max_cycles=200_000, valid_rate=1.0):
        super().__init__(dut, seed, tod, max_cycles)
        self.valid_rate = valid_rate
        self.seen = []          # (cycle, data, keep, last, user)
        self.observed = {}

    async def run(self, plan, drain=RESULT_LATENCY + 4):
        """plan: list of items, each ('frame', bytes, error, gap), ('reset',
        cycles, delay), ('cfg', PortCfg) or ('idle', cycles)."""
        dut = self.dut
        await self.start()
        self.items = deque(plan)
        busy = lambda: bool(self.queue)  # noqa: E731
        drained = 0
        while drained <= drain:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            self.tick_watchdog()
            self.next_items(busy)
            if self.plan_done(busy):
                drained += 1

            reset = self.count_reset()
            self.drive_common(reset)
            beat = None
            if self.queue and (reset or self.rng.random() < self.valid_rate):
                beat = self.queue.popleft()
            elif not self.queue and self.idle_left:
                self.idle_left -= 1
            if beat is None:
                dut.rx_axis_tvalid_i.value = 0
                dut.rx_axis_tdata_i.value = self.rng.getrandbits(512)
            else:
                data, keep, last, user = beat
                dut.rx_axis_tvalid_i.value = 1
                dut.rx_axis_tdata_i.value = data
                dut.rx_axis_tkeep_i.value = keep
                dut.rx_axis_tlast_i.value = int(last)
                dut.rx_axis_tuser_i.value = int(user)

            await ReadOnly()
            if beat is not None and not reset:
                self.seen.append((self.cycle, *beat))
            events = self.read_events(("event", "general", "ignore"))
            if reset:
                assert not events, f"cycle {self.cycle}: events {events} in reset"
            if events:
                self.observed[self.cycle] = events

    def expected(self):
        """Events of every frame seen, from the reference."""
        expected = {}
        self.due_frames = {}
        skipping = True
        frame = b""
        first = None
        last_cycle = None
        for cycle, data, keep, last, user in self.seen:
            # A reset before this beat starts a new skip
            if last_cycle is not None and any(self.in_reset.get(c) for c in range(last_cycle + 1, cycle)):
                skipping = True
                frame = b""
                first = None
            last_cycle = cycle
            if first is None:
                first = cycle
            frame += beat_bytes(data, keep)
            if not last:
                continue
            if not skipping:
                cfg = self.cfg_log[first]
                tod = self.tod[first]
                events = rx_events(frame, cfg, user, stamp(tod, cfg.rx_correction), tod.epoch,
                                   self.index)
                due = cycle + RESULT_LATENCY
                if events and not any(self.in_reset.get(c) for c in range(cycle + 1, due + 1)):
                    expected[due] = events
                self.due_frames[due] = frame
            skipping = False
            frame = b""
            first = None
        return expected

    def check(self):
        compare_events(self.expected(), self.observed, "rx", self.due_frames)


# =============================================================================
# Transmit path
# =============================================================================

class TxBench(Bench):
    """Frames into the transmit path, with output backpressure and resets."""

    def __init__(self, dut, seed, tod, max_cycles=200_000, valid_rate=1.0, ready_rate=1.0):
        super().__init__(dut, seed, tod, max_cycles)
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.ready_pattern = None
        self.accepted = []      # (cycle, data, keep, last, user)
        self.presented = {}     # cycle -> (data, keep, last, user)
        self.ready = {}
        self.s_ready = {}
        self.observed = {}

    async def run(self, plan, drain=64):
        """plan: list of items, each ('frame', bytes, error, gap), ('reset',
        cycles, delay) with delay cycles of traffic before the reset, ('cfg',
        PortCfg) or ('idle', cycles)."""
        dut = self.dut
        await self.start()
        self.items = deque(plan)
        current = None
        busy = lambda: current is not None or bool(self.queue)  # noqa: E731
        drained = 0
        while drained <= drain:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            self.tick_watchdog()
            self.next_items(busy)
            if self.plan_done(busy):
                drained += 1

            reset = self.count_reset()
            self.drive_common(reset)


            # A presented beat stays until it is taken
            if current is None and self.queue and self.rng.random() < self.valid_rate:
                current = self.queue.popleft()
            elif current is None and not self.queue and self.idle_left:
                self.idle_left -= 1
            if self.ready_pattern is not None:
                ready = self.ready_pattern(self.cycle)
            else:
                ready = self.rng.random() < self.ready_rate
            dut.m_axis_tready_i.value = int(ready)
            if current is None:
                dut.s_axis_tvalid_i.value = 0
                dut.s_axis_tdata_i.value = self.rng.getrandbits(512)
            else:
                data, keep, last, user = current
                dut.s_axis_tvalid_i.value = 1
                dut.s_axis_tdata_i.value = data
                dut.s_axis_tkeep_i.value = keep
                dut.s_axis_tlast_i.value = int(last)
                dut.s_axis_tuser_i.value = int(user)

            await ReadOnly()
            s_ready = int(dut.s_axis_tready_o.value)
            m_valid = int(dut.m_axis_tvalid_o.value)
            self.ready[self.cycle] = ready
            self.s_ready[self.cycle] = s_ready
            if reset:
                assert not s_ready and not m_valid, (
                    f"cycle {self.cycle}: tready {s_ready} tvalid {m_valid} in reset")
            if current is not None and s_ready:
                self.accepted.append((self.cycle, *current))
                current = None
            if m_valid:
                self.presented[self.cycle] = (int(dut.m_axis_tdata_o.value),
                                              int(dut.m_axis_tkeep_o.value),
                                              bool(int(dut.m_axis_tlast_o.value)),
                                              bool(int(dut.m_axis_tuser_o.value)))
            events = self.read_events(("event", "one_step", "one_step_ethernet", "reset_drop"))
            if reset:
                assert not events, f"cycle {self.cycle}: events {events} in reset"
            if events:
                self.observed[self.cycle] = events

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def segments(self):
        """Cycle ranges between resets: the first cycle in which the design
        runs again (the edge after release) up to the last before a reset."""
        cycles = sorted(self.in_reset)
        out = []
        start = None
        for cycle in cycles:
            if self.in_reset[cycle]:
                if start is not None:
                    out.append((start, cycle - 1))
                    start = None
            elif start is None and cycle > 0 and self.in_reset.get(cycle - 1):
                start = cycle + 1
        if start is not None:
            out.append((start, cycles[-1]))
        return out

    def check(self, full_rate=False, scapy_check=None):
        """Every check of the transmit path; returns the output frames."""
        frames_out = []
        expected_events = {}
        for start, end in self.segments():
            frames_out += self.check_segment(start, end, full_rate, expected_events, scapy_check)
        compare_events(expected_events, self.observed, "tx")
        return frames_out

    def check_segment(self, start, end, full_rate, expected_events, scapy_check):
        # Input ready is output ready of the cycle before
        assert self.s_ready[start - 1] == 0, f"cycle {start - 1}: tready high in the cycle of release"
        for cycle in range(start, end + 1):
            assert self.s_ready[cycle] == self.ready[cycle - 1], (
                f"cycle {cycle}: tready {self.s_ready[cycle]} after output ready {self.ready[cycle - 1]}")

        # Input dropped up to the first last beat, counted once
        accepted = [b for b in self.accepted if start - 1 <= b[0] <= end]
        stored = []
        dropping = True
        for beat in accepted:
            if dropping:
                if beat[3]:
                    dropping = False
                    if beat[0] + 1 <= end:
                        expected_events.setdefault(beat[0] + 1, {})["reset_drop"] = 1
                continue
            stored.append(beat)

        # Output beats in order: the abort beat, then the stored beats
        transfers = []
        shown = []
        for cycle in range(start, end + 1):
            if cycle in self.presented:
                if cycle + 1 <= end and not self.ready[cycle]:
                    assert self.presented.get(cycle + 1) == self.presented[cycle], (
                        f"cycle {cycle}: output changed while waiting for tready")
                if len(shown) == len(transfers):
                    shown.append(cycle)
                if self.ready[cycle]:
                    transfers.append((cycle, *self.presented[cycle]))
            else:
                assert len(shown) == len(transfers), f"cycle {cycle}: tvalid dropped before tready"
        assert transfers, "no output after reset"
        cycle0, data0, keep0, last0, user0 = transfers[0]
        assert shown[0] == start, f"abort beat shown in cycle {shown[0]}, expected {start}"
        assert (keep0, last0, user0) == (ABORT_KEEP, True, True) and (data0 & 0xFF) == ABORT_DATA, (
            f"first output beat keep {keep0:#x} last {last0} user {user0} is not the abort beat")
        outs = transfers[1:]
        assert len(outs) <= len(stored), "more output beats than stored input beats"
        if end == max(self.in_reset):
            assert len(outs) == len(stored), f"{len(stored) - len(outs)} beats never left"

        # Latency: two cycles, exact when the output was ready in between
        for k, out in enumerate(outs):
            accept_cycle = stored[k][0]
            shown_cycle = shown[k + 1]
            assert shown_cycle >= accept_cycle + TX_LATENCY, (
                f"beat {k}: accepted in cycle {accept_cycle}, shown in {shown_cycle}")
            if self.ready[accept_cycle] and self.ready.get(accept_cycle + 1):
                assert shown_cycle == accept_cycle + TX_LATENCY, (
                    f"beat {k}: accepted in cycle {accept_cycle}, shown in {shown_cycle} with output ready")
            if full_rate:
                assert shown_cycle == accept_cycle + TX_LATENCY

        # Frames: bytes after one-step insertion, keep, user, and the events
        frames = []
        begin = 0
        for k, out in enumerate(outs):
            in_beat = stored[k]
            assert out[2] == in_beat[2] and out[3] == in_beat[3] and out[4] == in_beat[4], (
                f"beat {k}: keep/last/user {out[2]:#x}/{out[3]}/{out[4]} "
                f"expected {in_beat[2]:#x}/{in_beat[3]}/{in_beat[4]}")
            if not out[3]:
                continue
            frame_in = b"".join(beat_bytes(b[1], b[2]) for b in stored[begin:k + 1])
            frame_out = b"".join(beat_bytes(b[1], b[2]) for b in outs[begin:k + 1])
            egress_cycle = outs[begin][0]
            cfg = self.cfg_log[egress_cycle]
            tod = self.tod[egress_cycle]
            egress = stamp(tod, cfg.tx_correction)
            want = tx_output(frame_in, cfg, egress)
            assert frame_out == want, (
                f"frame leaving in cycle {egress_cycle}: bytes differ at "
                f"{[i for i in range(len(want)) if frame_out[i] != want[i]][:12]}")
            events = tx_events(frame_in, cfg, out[4], egress, tod.epoch, self.index)
            due = out[0] + RESULT_LATENCY
            if events and due <= end:
                expected_events[due] = events
            frames.append((frame_in, frame_out, egress, cfg))
            if scapy_check is not None:
                scapy_check(frame_in, frame_out, egress, cfg)
            begin = k + 1
        return frames
