# =============================================================================
# test_rx_parser.py : receive parser unit tests
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IPOption_NOP

from ingress_tb import (WATCHDOG_NS, DESC_FIFO_DEPTH, LEGBUF_BEATS, LEG_COUNT, MAX_DGRAM, MIN_FRAME, RX_DESC,
                        RXC_NAME, beats_of, datagram_frame, datagram_of,
                        descriptor_fields, frame_beats, header_reason, other_frame, patch,
                        reset, rtp_frame, sample_point, next_cycle, seeded, start_clock,
                        value_of)

LEG = 1


def now_of(cycle):
    """Time driven on now_i: 2 or 3 ns per cycle, as at 480 MHz."""
    return 1_000_000 + cycle * 2 + cycle // 12


# -----------------------------------------------------------------------------
# Expected results
# -----------------------------------------------------------------------------

class Model:
    """Frame verdicts, write pointer and, when bounded, space and queue use."""

    def __init__(self, bounded):
        self.bounded = bounded
        self.free = LEGBUF_BEATS
        self.queued = 0
        self.wr_ptr = 0
        self.reasons = []
        self.good = []

    def frame(self, frame, user=0, ready=True):
        reason = "NOT_READY" if not ready else header_reason(frame, bool(user))
        if reason is None:
            need = beats_of(len(datagram_of(frame)))
            if self.bounded and need > self.free:
                reason = "BUF_OVERFLOW"
            elif self.bounded and self.queued >= DESC_FIFO_DEPTH:
                reason = "DESC_OVERFLOW"
            else:
                reason = "FRAME"
                self.good.append((frame, self.wr_ptr))
                self.wr_ptr = (self.wr_ptr + need) % LEGBUF_BEATS
                if self.bounded:
                    self.free -= need
                    self.queued += 1
        self.reasons.append(reason)
        return reason

    def returned(self, beats):
        self.free += beats


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------

class ParserTb:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.schedule = deque()
        self.ready = 1
        self.consume = True
        self.ready_rng = None
        self.events = []
        self.event_cycles = []
        self.descs = []
        self.desc_cycles = []
        self.arrivals = []
        self.last_cycles = []
        self.read_jobs = deque()
        self.read_issued = None
        self.read_data = {}
        self.free_pending = deque()
        self.freed = 0
        self.desc_ready = 0
        self.desc_limit = None
        start_clock(dut)
        self._idle_inputs()

    def _idle_inputs(self):
        dut = self.dut
        dut.rx_tvalid_i.value = 0
        dut.rx_tdata_i.value = 0
        dut.rx_tkeep_i.value = 0
        dut.rx_tlast_i.value = 0
        dut.rx_tuser_i.value = 0
        dut.ready_i.value = 0
        dut.now_i.value = 0
        dut.desc_ready_i.value = 0
        dut.buf_rd_en_i.value = 0
        dut.buf_rd_addr_i.value = 0
        dut.buf_free_valid_i.value = 0
        dut.buf_free_beats_i.value = 0

    async def start(self):
        await reset(self.dut)
        cocotb.start_soon(self._run())

    # Traffic
    def send(self, frame, user=0, gap=0):
        for index, (data, keep, last, beat_user) in enumerate(frame_beats(frame, user)):
            self.schedule.append((data, keep, last, beat_user, index == 0))
        for _ in range(gap):
            self.schedule.append(None)

    def idle(self, cycles):
        for _ in range(cycles):
            self.schedule.append(None)

    async def drain(self, extra=60):
        while self.schedule:
            await ClockCycles(self.dut.clk_i, 16)
        await ClockCycles(self.dut.clk_i, extra)
        while self.read_jobs or self.read_issued or self.free_pending:
            await ClockCycles(self.dut.clk_i, 16)
        await ClockCycles(self.dut.clk_i, 8)

    # Cycle loop
    async def _run(self):
        dut = self.dut
        while True:
            await next_cycle(dut)
            self.cycle += 1
            issued_before = self.read_issued
            self.read_issued = None

            item = self.schedule.popleft() if self.schedule else None
            if item is None:
                dut.rx_tvalid_i.value = 0
            else:
                data, keep, last, user, first = item
                dut.rx_tvalid_i.value = 1
                dut.rx_tdata_i.value = data
                dut.rx_tkeep_i.value = keep
                dut.rx_tlast_i.value = last
                dut.rx_tuser_i.value = user
                if first:
                    self.arrivals.append(now_of(self.cycle))
                if last:
                    self.last_cycles.append(self.cycle)
            dut.now_i.value = now_of(self.cycle)
            dut.ready_i.value = self.ready

            limited = self.desc_limit is not None and len(self.descs) >= self.desc_limit
            if self.consume and not limited:
                self.desc_ready = 1 if self.ready_rng is None else int(self.ready_rng.random() < 0.7)
            else:
                self.desc_ready = 0
            dut.desc_ready_i.value = self.desc_ready

            # One leg buffer read per cycle
            if self.read_jobs:
                desc, index = self.read_jobs[0]
                dut.buf_rd_en_i.value = 1
                dut.buf_rd_addr_i.value = (desc["buf_ptr"] + index) % LEGBUF_BEATS
                self.read_issued = (desc, index)
                if index + 1 == beats_of(desc["length"]):
                    self.read_jobs.popleft()
                else:
                    self.read_jobs[0] = (desc, index + 1)
            else:
                dut.buf_rd_en_i.value = 0

            if self.free_pending:
                beats = self.free_pending.popleft()
                dut.buf_free_valid_i.value = 1
                dut.buf_free_beats_i.value = beats
                self.freed += beats
            else:
                dut.buf_free_valid_i.value = 0

            await sample_point(dut)
            if not dut.rst_ni.value:
                assert not dut.cnt_valid_o.value and not dut.desc_valid_o.value
            if dut.cnt_valid_o.value:
                count = LEG_COUNT.unpack(value_of(dut.cnt_o))
                assert count["leg"] == LEG
                self.events.append(RXC_NAME[count["counter"]])
                self.event_cycles.append(self.cycle)
            if dut.desc_valid_o.value and self.desc_ready:
                desc = RX_DESC.unpack(value_of(dut.desc_o))
                desc["data"] = []
                self.descs.append(desc)
                self.desc_cycles.append(self.cycle)
                self.read_jobs.append((desc, 0))
            if issued_before is not None:
                desc, index = issued_before
                desc["data"].append(value_of(dut.buf_rd_data_o))
                if index + 1 == beats_of(desc["length"]):
                    self.free_pending.append(beats_of(desc["length"]))

    # Checks
    def check(self, model):
        assert len(self.events) == len(model.reasons), \
            f"{len(self.events)} counter events for {len(model.reasons)} frames"
        for number, (got, want) in enumerate(zip(self.events, model.reasons)):
            assert got == want, f"frame {number}: counted {got}, expected {want}"
        assert len(self.descs) == len(model.good), \
            f"{len(self.descs)} descriptors for {len(model.good)} good frames"
        good_arrivals = [arrival for arrival, reason in zip(self.arrivals, model.reasons)
                         if reason == "FRAME"]
        for desc, (frame, wr_ptr), arrival in zip(self.descs, model.good, good_arrivals):
            want = descriptor_fields(frame)
            for name, value in want.items():
                assert desc[name] == value, f"descriptor {name} {desc[name]:#x} != {value:#x}"
            assert desc["leg"] == LEG
            assert desc["buf_ptr"] == wr_ptr, f"buf_ptr {desc['buf_ptr']} != {wr_ptr}"
            assert desc["arrival"] == arrival, f"arrival {desc['arrival']} != {arrival}"
            stored = b"".join(beat.to_bytes(64, "little") for beat in desc["data"])
            dgram = datagram_of(frame)
            assert stored[:len(dgram)] == dgram, "leg buffer holds other data"


async def make_tb(dut):
    """Parser out of reset with its first frame, which reset cut, behind it."""
    tb = ParserTb(dut)
    await tb.start()
    tb.ready = 1
    tb.send(datagram_frame(40))
    await tb.drain(extra=10)
    assert tb.events == ["NOT_READY"], tb.events
    tb.events.clear()
    tb.event_cycles.clear()
    tb.arrivals.clear()
    tb.last_cycles.clear()
    return tb


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

GOOD_LENGTHS = [40, 41, 46, 63, 64, 65, 100, 110, 127, 128, 129, 200, 1000, 1500, 2047, 2048]


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_good_frames(dut):
    """Untagged and tagged datagrams from 40 to 2048 bytes."""
    tb = await make_tb(dut)
    model = Model(bounded=False)
    rng = seeded("good")
    for vlan in (False, True):
        for length in GOOD_LENGTHS:
            frame = datagram_frame(length, vlan=vlan, seq=length, timestamp=length * 90,
                                   ssrc=rng.getrandbits(32), dst_port=5000 + length)
            model.frame(frame)
            tb.send(frame, gap=rng.choice([0, 0, 1, 3]))
    await tb.drain()
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_drop_reasons(dut):
    """Every drop reason, tagged and untagged, between good frames."""
    tb = await make_tb(dut)
    model = Model(bounded=False)
    cases = []
    for vlan in (False, True):
        good = datagram_frame(100, vlan=vlan)
        l2 = 18 if vlan else 14
        cases += [
            (good, 1),
            (other_frame("arp", vlan), 0),
            (other_frame("ipv6_type"), 0),
            (other_frame("qinq"), 0),
            (patch(good, l2, b"\x65"), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"options": [IPOption_NOP()] * 4}), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"flags": "MF"}), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"frag": 185}), 0),
            (other_frame("tcp", vlan), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"proto": 1}), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"chksum": 0x1234}), 0),
            (patch(good, l2 + 16, b"\xef\x01\x02\x04"), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"len": 124}), 0),
            (rtp_frame(80, vlan=vlan, ip_fields={"len": 116}), 0),
            (rtp_frame(80, vlan=vlan, udp_fields={"len": 98}), 0),
            (rtp_frame(80, vlan=vlan, trailer=b"\0\0\0\0"), 0),
            (rtp_frame(80, vlan=vlan)[:-3], 0),
            (rtp_frame(MAX_DGRAM - 38, vlan=vlan), 0),
            (other_frame("short_udp", vlan), 0),
            (rtp_frame(80, vlan=vlan, rtp_version=0), 0),
            (rtp_frame(80, vlan=vlan, rtp_version=1), 0),
            (rtp_frame(80, vlan=vlan, rtp_version=3), 0),
            (good[:12], 0),
            (good[:30], 0),
            (other_frame("arp")[:30], 0),
            (rtp_frame(80, vlan=vlan, dst_ip="239.1.0.0")[:l2 + 18], 0),
        ]
    expected_kinds = set()
    for number, (frame, user) in enumerate(cases):
        expected_kinds.add(model.frame(frame, user))
        tb.send(frame, user=user, gap=number % 2)
        good = datagram_frame(64 + number, vlan=bool(number % 3))
        model.frame(good)
        tb.send(good)
    await tb.drain()
    tb.check(model)
    for reason in ("MAC_ERROR", "NOT_IPV4", "OPTIONS", "FRAGMENT", "NOT_UDP", "CHECKSUM",
                   "LENGTH", "NOT_RTP"):
        assert reason in expected_kinds, f"no case for {reason}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_min_frame_padding(dut):
    """A short datagram is padded to exactly 60 bytes, and only then."""
    tb = await make_tb(dut)
    model = Model(bounded=False)
    frames = [
        datagram_frame(40),
        datagram_frame(40, vlan=True),
        datagram_frame(42, vlan=True),
        datagram_frame(46),
        rtp_frame(0) + bytes(7),
        rtp_frame(0) + bytes(10),
        rtp_frame(0, vlan=True) + bytes(6),
        rtp_frame(0),
        rtp_frame(0, vlan=True),
        rtp_frame(2) + bytes(2),
    ]
    expected = ["FRAME", "FRAME", "FRAME", "FRAME", "LENGTH", "LENGTH", "LENGTH", "LENGTH",
                "LENGTH", "LENGTH"]
    for frame, want in zip(frames, expected):
        assert model.frame(frame) == want
        tb.send(frame)
    await tb.drain()
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_back_to_back_one_beat(dut):
    """One-beat frames in consecutive cycles, good and bad mixed."""
    tb = await make_tb(dut)
    model = Model(bounded=False)
    rng = seeded("one-beat")
    for number in range(400):
        choice = rng.random()
        vlan = rng.random() < 0.5
        if choice < 0.6:
            frame = datagram_frame(rng.choice([40, 42, 46]), vlan=vlan, seq=number)
        elif choice < 0.7:
            frame = rtp_frame(rng.randint(0, 6), vlan=vlan, seq=number)
        elif choice < 0.8:
            frame = rtp_frame(4, vlan=vlan, ip_fields={"chksum": number}, seq=number)
        elif choice < 0.9:
            frame = rtp_frame(4, vlan=vlan, rtp_version=1, seq=number)
        else:
            frame = rtp_frame(0, vlan=vlan, seq=number) + bytes(rng.randint(1, 9))
        user = int(rng.random() < 0.05)
        model.frame(frame, user)
        tb.send(frame, user=user)
    await tb.drain()
    tb.check(model)
    assert "FRAME" in model.reasons and "LENGTH" in model.reasons


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_leg_buffer_overflow(dut):
    """The leg buffer fills with unread datagrams and then takes space back."""
    tb = await make_tb(dut)
    tb.consume = False
    model = Model(bounded=True)
    for number in range(LEGBUF_BEATS // (MAX_DGRAM // 64) + 2):
        frame = datagram_frame(MAX_DGRAM, seq=number)
        model.frame(frame)
        tb.send(frame, gap=2)
    small = datagram_frame(40, seq=99)
    model.frame(small)
    tb.send(small)
    await tb.drain(extra=20)
    assert model.reasons.count("BUF_OVERFLOW") == 3

    # Read the oldest datagram, which returns its space while the parser is idle
    tb.desc_limit = 1
    tb.consume = True
    while tb.freed < 32:
        await ClockCycles(dut.clk_i, 4)
    tb.consume = False
    tb.desc_limit = None
    model.returned(32)
    await ClockCycles(dut.clk_i, 4)
    for number in range(2):
        frame = datagram_frame(MAX_DGRAM - 64 * number, seq=50 + number)
        model.frame(frame)
        tb.send(frame)
    await tb.drain(extra=20)
    tb.consume = True
    await tb.drain()
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_desc_fifo_overflow(dut):
    """Frames with no descriptor taken: those beyond the queue's depth overflow."""
    tb = await make_tb(dut)
    tb.consume = False
    model = Model(bounded=True)
    for number in range(DESC_FIFO_DEPTH + 3):
        frame = datagram_frame(40, vlan=bool(number % 2), seq=number)
        model.frame(frame)
        tb.send(frame)
    await tb.drain(extra=20)
    assert model.reasons.count("DESC_OVERFLOW") == 3
    tb.consume = True
    await tb.drain()
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_not_ready(dut):
    """Frames while not ready, ready rising mid-frame, reset mid-frame."""
    tb = ParserTb(dut)
    await tb.start()
    model = Model(bounded=False)

    # Not ready at the first beat
    tb.ready = 0
    for number in range(3):
        frame = datagram_frame(300 + number)
        model.frame(frame, ready=False)
        tb.send(frame)
    await tb.drain(extra=10)

    # Ready rises in the middle of a frame
    frame = datagram_frame(1000)
    model.frame(frame, ready=False)
    tb.send(frame)
    await ClockCycles(dut.clk_i, 5)
    tb.ready = 1
    good = datagram_frame(500)
    model.frame(good)
    tb.send(good)
    await tb.drain()
    tb.check(model)

    # Reset in the middle of a frame: the rest of it counts once as not ready
    await ClockCycles(dut.clk_i, 3)
    beats = frame_beats(datagram_frame(1500))
    for number, (data, keep, last, user) in enumerate(beats[:10]):
        tb.schedule.append((data, keep, last, user, number == 0))
    await ClockCycles(dut.clk_i, 6)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    tb.schedule.clear()
    tb.events.clear()
    tb.descs.clear()
    tb.arrivals.clear()
    for number, (data, keep, last, user) in enumerate(beats[10:]):
        tb.schedule.append((data, keep, last, user, number == 0))
    await next_cycle(dut)
    dut.rst_ni.value = 1
    model = Model(bounded=False)
    model.reasons.append("NOT_READY")
    for number in range(4):
        frame = datagram_frame(64 * number + 40, vlan=bool(number % 2))
        model.frame(frame)
        tb.send(frame)
    await tb.drain()
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_random_traffic(dut):
    """Random good and bad frames, gaps and descriptor stalls."""
    tb = await make_tb(dut)
    tb.ready_rng = seeded("stall")
    model = Model(bounded=False)
    rng = seeded("random")
    for number in range(300):
        vlan = rng.random() < 0.4
        length = rng.choice([40, 60, 110, 128, 300, 1024, 1400, 2048, rng.randint(40, 2048)])
        frame = datagram_frame(length, vlan=vlan, seq=number, timestamp=rng.getrandbits(32),
                               ssrc=rng.getrandbits(32), dst_port=rng.getrandbits(16))
        roll = rng.random()
        if roll < 0.05:
            frame = patch(frame, (18 if vlan else 14) + 10, b"\x00\x00")
        elif roll < 0.08:
            frame = frame[:-1] if len(frame) > MIN_FRAME else frame + b"\0"
        user = int(rng.random() < 0.03)
        model.frame(frame, user)
        tb.send(frame, user=user, gap=rng.choice([0, 0, 0, 1, 2, 5]))
    await tb.drain(extra=200)
    tb.check(model)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_latency(dut):
    """Cycles from the last beat on the port to the count and the descriptor."""
    tb = await make_tb(dut)
    model = Model(bounded=False)
    for length in (40, 1500):
        frame = datagram_frame(length)
        model.frame(frame)
        tb.send(frame, gap=40)
    await tb.drain()
    tb.check(model)
    for index in range(2):
        to_count = tb.event_cycles[index] - tb.last_cycles[index]
        to_desc = tb.desc_cycles[index] - tb.last_cycles[index]
        dut._log.info("last beat to count %d cycles, to descriptor %d cycles", to_count, to_desc)
        assert to_count == 5
        assert to_desc == 6
