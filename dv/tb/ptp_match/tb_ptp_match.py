# =============================================================================
# tb_ptp_match.py : matcher against the model matcher
# =============================================================================

import random
import sys
from collections import deque
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
MODEL_DIR = ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

import sim_options  # noqa: E402
from sps_ptp_model import match as m  # noqa: E402

CLOCK_NS = 2
WATCHDOG_CYCLES = 400_000
WATCHDOG_NS = WATCHDOG_CYCLES * CLOCK_NS
LATENCY = 9
SECOND = 1_000_000_000

PARENT = m.port_identity(0x0011_22FF_FE33_4455, 1)
FOREIGN = m.port_identity(0x0066_77FF_FE88_99AA, 3)
OWN = m.port_identity(0x00AA_BBFF_FECC_DDEE, 2)
OTHER_OWN = m.port_identity(0x00AA_BBFF_FECC_DDEE, 7)
DOMAIN = 24

# =============================================================================
# Packed structures, most significant field first
# =============================================================================

MSG_FIELDS = (("msg_type", 4), ("domain", 8), ("two_step", 1), ("correction", 64),
              ("source_port", 80), ("seq_id", 16), ("body_sec", 48), ("body_ns", 32),
              ("requesting_port", 80), ("stamp_sec", 48), ("stamp_ns", 30), ("stamp_frac", 16),
              ("epoch", 4))
CFG_FIELDS = (("slave_port", 3), ("domain", 8), ("parent_port", 80), ("own_port", 80))
SAMPLE_FIELDS = (("kind", 1), ("far", 1), ("value", 64), ("far_sec", 48), ("far_ns", 30),
                 ("epoch", 4))
EVENT_NAMES = ("sync_replaced", "follow_up_unmatched", "delay_resp_unmatched",
               "delay_resp_no_sync", "stale_epoch", "sync_sample", "delay_sample", "bad_origin")
EVENT_FIELDS = tuple((name, 2 if name == "stale_epoch" else 1) for name in EVENT_NAMES)

# Drops judged on arrival leave the matcher two cycles after the message
ARRIVAL_EVENTS = ("sync_replaced", "follow_up_unmatched", "delay_resp_unmatched", "stale_epoch",
                  "bad_origin")
ARRIVAL_LATENCY = 2


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name) or 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def message_word(message):
    fields = dict(vars(message))
    fields["two_step"] = int(message.two_step)
    fields["stamp_sec"] = message.stamp.sec
    fields["stamp_ns"] = message.stamp.ns
    fields["stamp_frac"] = message.stamp.frac
    return pack(MSG_FIELDS, fields)


# =============================================================================
# Bench
# =============================================================================

CLOCKED = set()


class MatchBench:
    """sps_ptp_match and the model matcher on the same messages, cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.config = m.MatchConfig(domain=DOMAIN, parent_port=PARENT, own_port=OWN)
        self.model = m.Matcher(m.MatchConfig(**vars(self.config)))
        self.epoch = 0
        self.clocks = 0
        self.expected = deque()
        self.counts = {name: 0 for name in EVENT_NAMES}
        self.model_counts = {name: 0 for name in m.MATCH_EVENTS}
        assert set(m.MATCH_EVENTS) == set(EVENT_NAMES)
        self.samples = []
        self.no_sync = deque()
        self.discarded = 0
        self.arrival = {}

    async def start(self):
        dut = self.dut
        dut.rst_ni.set(Immediate(0))
        dut.rx_valid_i.set(Immediate(0))
        dut.tx_valid_i.set(Immediate(0))
        dut.clear_i.set(Immediate(0))
        dut.epoch_i.set(Immediate(0))
        dut.rx_msg_i.set(Immediate(0))
        dut.tx_msg_i.set(Immediate(0))
        dut.cfg_i.set(Immediate(self.cfg_word()))
        await Timer(1, unit="ns")
        if id(dut) not in CLOCKED:
            CLOCKED.add(id(dut))
            cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def cfg_word(self):
        return pack(CFG_FIELDS, {"slave_port": 2, "domain": self.config.domain,
                                 "parent_port": self.config.parent_port,
                                 "own_port": self.config.own_port})

    async def tick(self, rx=None, tx=None, clear=False, config=None):
        dut = self.dut
        if config is not None:
            self.config = config
            clear = True
        dut.cfg_i.value = self.cfg_word()
        dut.clear_i.value = int(clear)
        dut.epoch_i.value = self.epoch
        dut.rx_valid_i.value = int(rx is not None)
        dut.tx_valid_i.value = int(tx is not None)
        if rx is not None:
            dut.rx_msg_i.value = message_word(rx)
        if tx is not None:
            dut.tx_msg_i.value = message_word(tx)

        # Model of the same cycle
        if config is not None:
            self.model.config = m.MatchConfig(**vars(config))
        if clear:
            self.model.clear()
            self._discard()
        sample = self.model.cycle(self.epoch, rx=rx, tx=tx)
        for name in self.model.pulses:
            self.model_counts[name] += 1
        self.arrival[self.clocks + ARRIVAL_LATENCY] = [self.model.pulses.count(name)
                                                       for name in ARRIVAL_EVENTS]
        if "delay_resp_no_sync" in self.model.pulses:
            self.no_sync.append(self.clocks)
        if sample is not None:
            self.expected.append((self.clocks + LATENCY, sample))

        await ReadOnly()
        self._check()
        await RisingEdge(dut.clk_i)
        self.clocks += 1

    def _discard(self):
        # A clear drops every pair of an earlier message still in the pipeline:
        # samples due from this cycle on, and the no-sync counts of Delay_Resps
        # that reached the matcher in the six cycles before
        for _, sample in self.expected:
            name = "sync_sample" if sample.kind == m.SAMPLE_SYNC else "delay_sample"
            self.model_counts[name] -= 1
            self.discarded += 1
        self.expected.clear()
        while self.no_sync and self.no_sync[0] < self.clocks - 6:
            self.no_sync.popleft()
        self.model_counts["delay_resp_no_sync"] -= len(self.no_sync)
        self.no_sync.clear()

    def _check(self):
        dut = self.dut
        events = unpack(EVENT_FIELDS, int(dut.events_o.value))
        for name, value in events.items():
            self.counts[name] += value
        want = self.arrival.pop(self.clocks, [0] * len(ARRIVAL_EVENTS))
        got = [events[name] for name in ARRIVAL_EVENTS]
        assert got == want, f"clock {self.clocks}: {ARRIVAL_EVENTS} {got}, model {want}"
        valid = int(dut.sample_valid_o.value)
        due = self.expected and self.expected[0][0] == self.clocks
        assert not self.expected or self.expected[0][0] >= self.clocks, "sample missed"
        assert valid == int(bool(due)), (
            f"clock {self.clocks}: sample_valid_o {valid}, model {self.expected[:1]}")
        if valid:
            _, want = self.expected.popleft()
            got = unpack(SAMPLE_FIELDS, int(dut.sample_o.value))
            assert want.fields_match(got), f"clock {self.clocks}: sample {got}, model {want}"
            # Fields that the model leaves open are zero
            if not got["far"]:
                assert got["far_sec"] == 0 and got["far_ns"] == 0, f"near sample {got}"
            else:
                assert got["value"] == 0, f"far sample {got}"
                if got["kind"] == m.SAMPLE_DELAY:
                    assert got["far_sec"] == 0 and got["far_ns"] == 0, f"far delay {got}"
            self.samples.append(got)

    async def drain(self):
        for _ in range(LATENCY + 4):
            await self.tick()
        assert not self.expected

    def check_counts(self):
        for name in m.MATCH_EVENTS:
            assert self.counts[name] == self.model_counts[name], (
                f"{name}: {self.counts[name]} counted, model {self.model_counts[name]}")


# =============================================================================
# Messages
# =============================================================================

class Traffic:
    """Messages of a parent, a foreign master and a foreign domain, with times that
    fall near and far, on both sides of every range boundary."""

    def __init__(self, rng, bench):
        self.rng = rng
        self.bench = bench
        self.local = 1_700_000_000 * SECOND + rng.randrange(SECOND)
        self.sequence = rng.randrange(1 << 16)
        self.bad_rate = 0.02

    def stamp(self):
        rng = self.rng
        self.local += rng.randrange(1, 40_000_000)
        sec, ns = divmod(self.local, SECOND)
        return m.Stamp(sec, ns, rng.randrange(1 << 16))

    def difference_ns(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.45:
            return rng.randrange(-100_000, 100_000)
        if choice < 0.65:
            return rng.randrange(-2 * SECOND, 2 * SECOND)
        if choice < 0.8:
            # Around the 2^31 ns limit and the two-second boundary
            edge = rng.choice((1 << 31, 2 * SECOND, 3 * SECOND, 2 * SECOND + 999_999_999))
            return rng.choice((1, -1)) * (edge + rng.randrange(-3, 4))
        if choice < 0.95:
            return rng.randrange(-100 * SECOND, 100 * SECOND)
        return rng.randrange(-(1 << 60), 1 << 60)

    def origin(self, stamp):
        """Body seconds and ns of a master time some distance from a stamp."""
        value = stamp.sec * SECOND + stamp.ns - self.difference_ns()
        sec, ns = divmod(value, SECOND)
        if self.rng.random() < self.bad_rate:
            # ns of 10^9 and above, which no master sends
            ns = self.rng.choice((SECOND, (1 << 32) - 1, self.rng.randrange(SECOND, 1 << 32)))
        return m.wrap(sec, 48), ns

    def correction(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.6:
            return rng.randrange(-(1 << 24), 1 << 24)
        if choice < 0.9:
            return rng.randrange(-(1 << 48), 1 << 48)
        return rng.randrange(1 << 64)

    def source(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.85:
            return PARENT, DOMAIN
        if choice < 0.93:
            return FOREIGN, DOMAIN
        return PARENT, DOMAIN + 1

    def epoch_of_stamp(self):
        # A message in flight through a port keeps the epoch of its stamp
        if self.rng.random() < 0.08:
            return (self.bench.epoch - 1) % 16
        return self.bench.epoch

    def next_sequence(self):
        self.sequence = (self.sequence + 1) & 0xFFFF
        return self.sequence

    def sync(self, two_step):
        port, domain = self.source()
        stamp = self.stamp()
        sec, ns = self.origin(stamp)
        message = m.PtpMessage(m.MSG_SYNC, domain, two_step, self.correction(), port,
                               self.next_sequence(), 0 if two_step else sec,
                               0 if two_step else ns, 0, stamp, self.epoch_of_stamp())
        follow_up = m.PtpMessage(m.MSG_FOLLOW_UP, domain, False, self.correction(), port,
                                 self.sequence, sec, ns)
        return message, follow_up

    def delay_req(self):
        stamp = self.stamp()
        domain = DOMAIN if self.rng.random() < 0.95 else DOMAIN + 1
        request = m.PtpMessage(m.MSG_DELAY_REQ, domain, False, 0, OWN, self.next_sequence(),
                               stamp=stamp, epoch=self.epoch_of_stamp())
        sec, ns = self.origin(stamp)
        requesting = OWN if self.rng.random() < 0.9 else OTHER_OWN
        port, resp_domain = self.source()
        response = m.PtpMessage(m.MSG_DELAY_RESP, resp_domain, False, self.correction(), port,
                                self.sequence, sec, ns, requesting)
        return request, response


async def random_traffic(bench, rng, cycles, exchanges_per_cycle=0.2, epoch_rate=0.005,
                         clear_rate=0.002):
    traffic = Traffic(rng, bench)
    pending_rx = []
    pending_tx = deque()
    for now in range(cycles):
        # New exchanges; later messages of one follow a few cycles apart
        if rng.random() < exchanges_per_cycle:
            kind = rng.random()
            if kind < 0.3:
                sync, _ = traffic.sync(False)
                pending_rx.append((now, sync))
            elif kind < 0.65:
                sync, follow_up = traffic.sync(True)
                fate = rng.random()
                if fate < 0.75:
                    pending_rx.append((now, sync))
                    pending_rx.append((now + rng.randrange(1, 12), follow_up))
                elif fate < 0.85:
                    # Reordered
                    pending_rx.append((now + 1, sync))
                    pending_rx.append((now, follow_up))
                elif fate < 0.92:
                    pending_rx.append((now, sync))
                    pending_rx.append((now + rng.randrange(1, 12),
                                       replace(follow_up, seq_id=follow_up.seq_id ^ 1)))
                else:
                    # Follow_Up lost
                    pending_rx.append((now, sync))
            else:
                request, response = traffic.delay_req()
                pending_tx.append(request)
                fate = rng.random()
                if fate < 0.8:
                    pending_rx.append((now + rng.randrange(0, 12), response))
                elif fate < 0.9:
                    pending_rx.append((now + rng.randrange(0, 12),
                                       replace(response, seq_id=response.seq_id ^ 4)))

        # One rx message a cycle, the oldest that is due
        rx = tx = None
        for index, (due, message) in enumerate(pending_rx):
            if due <= now:
                rx = message
                del pending_rx[index]
                break
        if pending_tx:
            tx = pending_tx.popleft()

        # Steps of the clock between the messages of one exchange
        if rng.random() < epoch_rate:
            bench.epoch = (bench.epoch + 1) % 16
        clear = rng.random() < clear_rate
        await bench.tick(rx=rx, tx=tx, clear=clear)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_exchanges(dut):
    rng = random.Random(sim_options.seed() * 104_729 + 3)
    bench = MatchBench(dut)
    await bench.start()
    await random_traffic(bench, rng, 60_000)
    await bench.drain()
    bench.check_counts()
    kinds = {(sample["kind"], sample["far"]) for sample in bench.samples}
    dut._log.info(f"{len(bench.samples)} samples, kinds {sorted(kinds)}, counts {bench.counts}")
    assert kinds == {(0, 0), (0, 1), (1, 0), (1, 1)}


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def back_to_back(dut):
    # One message every cycle and a Delay_Req in most cycles
    rng = random.Random(sim_options.seed() * 7 + 5)
    bench = MatchBench(dut)
    await bench.start()
    await random_traffic(bench, rng, 20_000, exchanges_per_cycle=0.7, epoch_rate=0.02,
                         clear_rate=0.01)
    await bench.drain()
    bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def epoch_inside_exchange(dut):
    # A step between Sync and Follow_Up, and between Delay_Req and Delay_Resp
    rng = random.Random(sim_options.seed() * 31 + 1)
    bench = MatchBench(dut)
    await bench.start()
    traffic = Traffic(rng, bench)
    traffic.difference_ns = lambda: rng.randrange(-10_000, 10_000)
    traffic.source = lambda: (PARENT, DOMAIN)
    traffic.epoch_of_stamp = lambda: bench.epoch
    for _ in range(300):
        one_step, _ = traffic.sync(False)
        await bench.tick(rx=one_step)
        sync, follow_up = traffic.sync(True)
        await bench.tick(rx=sync)
        if rng.random() < 0.5:
            bench.epoch = (bench.epoch + 1) % 16
        for _ in range(rng.randrange(3)):
            await bench.tick()
        await bench.tick(rx=follow_up)
        request, response = traffic.delay_req()
        response = replace(response, requesting_port=OWN, source_port=PARENT, domain=DOMAIN)
        await bench.tick(tx=request)
        if rng.random() < 0.5:
            bench.epoch = (bench.epoch + 1) % 16
        for _ in range(rng.randrange(3)):
            await bench.tick()
        await bench.tick(rx=response)
        # Response matched in the cycle of a new request, before it replaces the old
        request, response = traffic.delay_req()
        response = replace(response, requesting_port=OWN, source_port=PARENT, domain=DOMAIN)
        await bench.tick(tx=request)
        next_request, _ = traffic.delay_req()
        await bench.tick(rx=response, tx=next_request)
    await bench.drain()
    bench.check_counts()
    assert bench.counts["delay_sample"] > 50
    assert bench.counts["follow_up_unmatched"] > 50


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def configuration_writes(dut):
    # New parent and own identity: a write clears, and the new values act at once
    rng = random.Random(sim_options.seed() * 17 + 9)
    bench = MatchBench(dut)
    await bench.start()
    traffic = Traffic(rng, bench)
    traffic.difference_ns = lambda: rng.randrange(-10_000, 10_000)
    identities = (PARENT, FOREIGN)
    for _ in range(400):
        parent = rng.choice(identities)
        traffic.source = lambda: (rng.choice(identities), DOMAIN)
        sync, follow_up = traffic.sync(True)
        await bench.tick(rx=sync)
        if rng.random() < 0.3:
            await bench.tick(config=m.MatchConfig(domain=DOMAIN, parent_port=parent,
                                                  own_port=rng.choice((OWN, OTHER_OWN))))
        await bench.tick(rx=follow_up)
        request, response = traffic.delay_req()
        await bench.tick(tx=request)
        if rng.random() < 0.2:
            await bench.tick(rx=response, config=m.MatchConfig(domain=DOMAIN, parent_port=parent,
                                                               own_port=OWN))
        else:
            await bench.tick(rx=response)
    await bench.drain()
    bench.check_counts()


# =============================================================================
# Cases where the exact definition fixes what the model leaves open
# =============================================================================

async def stale_pairs(dut, seed, pairs, two_step, gap):
    """A stale Sync and a stale Delay_Req in one cycle, pairs times, with
    gap(rng) idle cycles after each; every drop is counted."""
    rng = random.Random(seed)
    bench = MatchBench(dut)
    await bench.start()
    traffic = Traffic(rng, bench)
    traffic.source = lambda: (PARENT, DOMAIN)
    for _ in range(pairs):
        sync, _ = traffic.sync(two_step(rng))
        request, _ = traffic.delay_req()
        request = replace(request, domain=DOMAIN)
        bench.epoch = (bench.epoch + 1) % 16
        await bench.tick(rx=replace(sync, epoch=(bench.epoch - 1) % 16),
                         tx=replace(request, epoch=(bench.epoch - 1) % 16))
        for _ in range(gap(rng)):
            await bench.tick()
    await bench.drain()
    bench.check_counts()
    assert bench.counts["stale_epoch"] == 2 * pairs, bench.counts


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def stale_in_both_directions(dut):
    # A stale Sync and a stale Delay_Req in one cycle count two stale drops
    await stale_pairs(dut, 5, 50, lambda rng: True, lambda rng: rng.randrange(0, 3))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def stale_pairs_in_a_row(dut):
    # 40 stale pairs in a row: both drops of a cycle are counted in that
    # cycle, with no backlog to overflow
    await stale_pairs(dut, 8, 40, lambda rng: rng.random() < 0.5, lambda rng: 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def bad_origin(dut):
    # An origin with ns of 10^9 or more gives no sample and clears the waiting Sync
    rng = random.Random(6)
    bench = MatchBench(dut)
    await bench.start()
    traffic = Traffic(rng, bench)
    traffic.source = lambda: (PARENT, DOMAIN)
    traffic.difference_ns = lambda: rng.randrange(-10_000, 10_000)
    traffic.epoch_of_stamp = lambda: bench.epoch
    traffic.bad_rate = 0
    samples = 0
    for _ in range(40):
        sync, follow_up = traffic.sync(True)
        bad_ns = rng.choice((SECOND, SECOND + 1, (1 << 32) - 1))
        await bench.tick(rx=sync)
        await bench.tick(rx=replace(follow_up, body_ns=bad_ns))
        await bench.tick(rx=follow_up)
        one_step, _ = traffic.sync(False)
        await bench.tick(rx=replace(one_step, body_ns=bad_ns))
        one_step, _ = traffic.sync(False)
        await bench.tick(rx=one_step)
        samples += 1
    for _ in range(LATENCY + 4):
        await bench.tick()
    bench.check_counts()
    assert bench.counts["bad_origin"] == 80, bench.counts
    assert bench.counts["follow_up_unmatched"] == 40, bench.counts
    assert bench.counts["sync_sample"] == samples, bench.counts


# Q2: samples of messages that reached the matcher before a clear never leave it
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def clear_discards_pipeline(dut):
    rng = random.Random(sim_options.seed() * 29 + 5)
    bench = MatchBench(dut)
    await bench.start()
    traffic = Traffic(rng, bench)
    traffic.source = lambda: (PARENT, DOMAIN)
    traffic.difference_ns = lambda: rng.randrange(-10_000, 10_000)
    traffic.epoch_of_stamp = lambda: bench.epoch
    for gap in range(1, LATENCY + 3):
        # A one-step Sync with a Delay_Req, the Delay_Resp a cycle later, and a
        # clear gap cycles after the Sync
        sync, _ = traffic.sync(False)
        stamp = traffic.stamp()
        sequence = traffic.next_sequence()
        request = m.PtpMessage(m.MSG_DELAY_REQ, DOMAIN, False, 0, OWN, sequence, stamp=stamp,
                               epoch=bench.epoch)
        sec, ns = traffic.origin(stamp)
        response = m.PtpMessage(m.MSG_DELAY_RESP, DOMAIN, False, 0, PARENT, sequence, sec, ns, OWN)
        before = len(bench.samples)
        await bench.tick(rx=sync, tx=request)
        await bench.tick(rx=response, clear=gap == 1)
        for _ in range(gap - 2):
            await bench.tick()
        if gap >= 2:
            await bench.tick(clear=True)
        await bench.drain()
        left = len(bench.samples) - before
        expected = 2 if gap > LATENCY + 1 else 1 if gap > LATENCY else 0
        assert left == expected, f"clear {gap} cycles after the Sync: {left} samples, not {expected}"
    bench.check_counts()
    assert bench.discarded > 0
