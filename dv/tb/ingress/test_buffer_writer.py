# =============================================================================
# test_buffer_writer.py : buffer writer unit tests
# =============================================================================

import itertools
import logging
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWBus, AxiBBus, AxiWBus

from ingress_tb import (WATCHDOG_NS, BEAT_BYTES, DEC_ACCEPT, DEC_COMMAND, DEC_DROP, DECISION, FLOW_CMD_DISABLE,
                        FLOW_CMD_ENABLE, GLOBAL_CFG, LEGBUF_BEATS, WRITTEN, beats_of,
                        next_cycle, random_payload, reset, sample_point, seeded, start_clock,
                        value_of)

CREDITS = 32
MAX_WRITES = 128
SLOT_BYTES = 2048
BUF_BASE = 0x0000_ABCD_E800
RAM_SIZE = 16384 * SLOT_BYTES
FILL = 0xA5


# -----------------------------------------------------------------------------
# AXI RAM on the unit's suffixed port names
# -----------------------------------------------------------------------------

def suffixed(bus_class, outputs):
    """Bus class whose signal names carry the _o or _i suffix of the port."""
    def name(signal):
        return f"{signal}_o" if signal in outputs else f"{signal}_i"

    class Bus(bus_class):
        _signals = {signal: name(signal) for signal in bus_class._signals}
        _optional_signals = {signal: name(signal) for signal in bus_class._optional_signals}
    return Bus


AW_OUT = {"awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
          "awvalid", "awqos", "awregion", "awuser"}
W_OUT = {"wdata", "wstrb", "wlast", "wvalid", "wuser"}
B_OUT = {"bready"}


class SlotRam(AxiRamWrite):
    """Packet memory at BUF_BASE that answers SLVERR for chosen slots."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.bad_slots = set()

    async def _write(self, address, data):
        offset = address - BUF_BASE
        if offset // SLOT_BYTES in self.bad_slots:
            raise ValueError("slot refuses writes")
        await super()._write(offset, data)


def axi_ram(dut):
    bus = AxiWriteBus(
        suffixed(AxiAWBus, AW_OUT)(dut, "m_axi"),
        suffixed(AxiWBus, W_OUT)(dut, "m_axi"),
        suffixed(AxiBBus, B_OUT)(dut, "m_axi"),
    )
    ram = SlotRam(bus, dut.clk_i, dut.rst_ni, reset_active_level=False, size=RAM_SIZE)
    ram.write(0, bytes([FILL]) * RAM_SIZE)
    return ram


def pauses(rng, busy):
    while True:
        yield int(rng.random() < busy)


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------

class WriterTb:
    def __init__(self, dut, own_slave=False):
        self.dut = dut
        self.cycle = 0
        self.credits = CREDITS
        self.decisions = deque()
        self.sent = []
        self.legbuf = [[0] * LEGBUF_BEATS for _ in range(2)]
        self.wr_ptr = [0, 0]
        self.free = [LEGBUF_BEATS, LEGBUF_BEATS]
        self.expected_frees = [deque(), deque()]
        self.expected_reads = [deque(), deque()]
        self.read_pending = [None, None]
        self.written = []
        self.written_cycles = []
        self.written_rng = None
        self.write_errors = 0
        self.aw_log = []
        self.w_cycles = []
        self.own_slave = own_slave
        self.b_hold = False
        self.b_latency = 0
        self.b_queue = deque()
        self.w_beats = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.slot_data = {}
        start_clock(dut)
        for name in ("dec_valid_i", "dec_i", "buf0_rd_data_i", "buf1_rd_data_i",
                     "written_ready_i", "m_axi_awready_i", "m_axi_wready_i", "m_axi_bvalid_i",
                     "m_axi_bresp_i", "m_axi_bid_i"):
            getattr(dut, name).value = 0
        dut.cfg_i.value = GLOBAL_CFG.pack(rx_enable=1, buf_base=BUF_BASE, port_overhead=24,
                                          resync_k=2)

    async def start(self):
        await reset(self.dut)
        cocotb.start_soon(self._run())

    # Decisions
    def space(self, leg, length):
        return self.free[leg] >= beats_of(length)

    def packet(self, kind, leg, length, slot=0, rng=None, **fields):
        """Place a datagram in the leg buffer model and queue its decision."""
        payload = random_payload(rng, length)
        beats = beats_of(length)
        raw = payload + random_payload(rng, beats * BEAT_BYTES - length)
        ptr = self.wr_ptr[leg]
        for beat in range(beats):
            self.legbuf[leg][(ptr + beat) % LEGBUF_BEATS] = int.from_bytes(
                raw[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little")
        self.wr_ptr[leg] = (ptr + beats) % LEGBUF_BEATS
        self.free[leg] -= beats
        self.expected_frees[leg].append((kind, beats, ptr))
        decision = dict(kind=kind, leg=leg, buf_ptr=ptr, length=length, slot=slot, **fields)
        if kind == DEC_ACCEPT:
            self.slot_data[len(self.sent) + len(self.decisions)] = payload
            self.expected_reads[leg].extend((ptr + beat) % LEGBUF_BEATS for beat in range(beats))
        self.decisions.append(decision)
        return decision

    def command(self, cmd, flow):
        self.decisions.append(dict(kind=DEC_COMMAND, cmd=cmd, flow=flow))

    async def wait_space(self, leg, length):
        while not self.space(leg, length):
            await ClockCycles(self.dut.clk_i, 4)

    async def drain(self, timeout=200000):
        for _ in range(timeout // 16):
            expected = sum(1 for d in self.sent if d["kind"] != DEC_DROP)
            if not self.decisions and len(self.written) == expected \
                    and self.credits == CREDITS and not any(self.expected_frees):
                break
            await ClockCycles(self.dut.clk_i, 16)
        else:
            raise AssertionError("writer did not drain")
        await ClockCycles(self.dut.clk_i, 8)

    # Cycle loop
    async def _run(self):
        dut = self.dut
        rd_en = [dut.buf0_rd_en_o, dut.buf1_rd_en_o]
        rd_addr = [dut.buf0_rd_addr_o, dut.buf1_rd_addr_o]
        rd_data = [dut.buf0_rd_data_i, dut.buf1_rd_data_i]
        free_valid = [dut.buf0_free_valid_o, dut.buf1_free_valid_o]
        free_beats = [dut.buf0_free_beats_o, dut.buf1_free_beats_o]
        while True:
            await next_cycle(dut)
            self.cycle += 1
            for leg in range(2):
                if self.read_pending[leg] is not None:
                    rd_data[leg].value = self.legbuf[leg][self.read_pending[leg]]
                    self.read_pending[leg] = None

            if self.decisions and self.credits > 0 and dut.rst_ni.value:
                decision = self.decisions.popleft()
                dut.dec_valid_i.value = 1
                dut.dec_i.value = DECISION.pack(**decision)
                self.credits -= 1
                self.sent.append(decision)
            else:
                dut.dec_valid_i.value = 0

            ready = 1 if self.written_rng is None else int(self.written_rng.random() < 0.6)
            dut.written_ready_i.value = ready
            if self.own_slave:
                self._drive_slave()

            await sample_point(dut)
            if not dut.rst_ni.value:
                for name in ("dec_credit_o", "buf0_rd_en_o", "buf1_rd_en_o", "buf0_free_valid_o",
                             "buf1_free_valid_o", "m_axi_awvalid_o", "m_axi_wvalid_o",
                             "m_axi_bready_o", "written_valid_o", "write_error_o"):
                    assert not getattr(dut, name).value, f"{name} high in reset"
                continue
            if dut.dec_credit_o.value:
                self.credits += 1
                assert self.credits <= CREDITS
            for leg in range(2):
                if rd_en[leg].value:
                    address = value_of(rd_addr[leg])
                    assert self.expected_reads[leg], "read of no accepted packet"
                    assert address == self.expected_reads[leg].popleft(), "read out of order"
                    self.read_pending[leg] = address
                if free_valid[leg].value:
                    beats = value_of(free_beats[leg])
                    kind, want, ptr = self.expected_frees[leg].popleft()
                    assert beats == want, f"leg {leg} freed {beats} beats, expected {want}"
                    if kind == DEC_ACCEPT:
                        unread = [a for a in self.expected_reads[leg]
                                  if (a - ptr) % LEGBUF_BEATS < want]
                        assert not unread, "space returned before its beats were read"
                    self.free[leg] += beats
            if dut.written_valid_o.value and ready:
                self.written.append(WRITTEN.unpack(value_of(dut.written_o)))
                self.written_cycles.append(self.cycle)
            if dut.write_error_o.value:
                self.write_errors += 1
            if dut.m_axi_awvalid_o.value and dut.m_axi_awready_i.value:
                self.aw_log.append({
                    "id": value_of(dut.m_axi_awid_o), "addr": value_of(dut.m_axi_awaddr_o),
                    "len": value_of(dut.m_axi_awlen_o), "size": value_of(dut.m_axi_awsize_o),
                    "burst": value_of(dut.m_axi_awburst_o), "cache": value_of(dut.m_axi_awcache_o),
                    "lock": value_of(dut.m_axi_awlock_o), "prot": value_of(dut.m_axi_awprot_o)})
                self.outstanding += 1
                self.max_outstanding = max(self.max_outstanding, self.outstanding)
            if dut.m_axi_wvalid_o.value and dut.m_axi_wready_i.value:
                self.w_cycles.append(self.cycle)
                if self.own_slave:
                    self.w_beats += 1
                    if dut.m_axi_wlast_o.value:
                        self.b_queue.append(self.cycle + self.b_latency)
            if dut.m_axi_bvalid_i.value and dut.m_axi_bready_o.value:
                self.outstanding -= 1
                if self.own_slave:
                    self.b_queue.popleft()

    def _drive_slave(self):
        dut = self.dut
        dut.m_axi_awready_i.value = 1
        dut.m_axi_wready_i.value = 1
        ready = self.b_queue and not self.b_hold and self.b_queue[0] <= self.cycle
        dut.m_axi_bvalid_i.value = int(bool(ready))
        dut.m_axi_bresp_i.value = 0
        dut.m_axi_bid_i.value = 0

    def restart(self):
        """Forget everything in flight, as a reset does."""
        self.credits = CREDITS
        self.decisions.clear()
        self.sent.clear()
        self.wr_ptr = [0, 0]
        self.free = [LEGBUF_BEATS, LEGBUF_BEATS]
        self.expected_frees = [deque(), deque()]
        self.expected_reads = [deque(), deque()]
        self.read_pending = [None, None]
        self.written.clear()
        self.written_cycles.clear()
        self.write_errors = 0
        self.aw_log.clear()
        self.w_cycles.clear()
        self.slot_data.clear()
        self.b_queue.clear()
        self.outstanding = 0

    # Checks
    def check(self, ram=None, bad_slots=()):
        expected = [(index, d) for index, d in enumerate(self.sent) if d["kind"] != DEC_DROP]
        assert len(self.written) == len(expected)
        for got, (index, decision) in zip(self.written, expected):
            if decision["kind"] == DEC_COMMAND:
                assert got["is_cmd"] == 1 and got["cmd"] == decision["cmd"]
                assert got["flow"] == decision["flow"] and got["error"] == 0
                continue
            assert got["is_cmd"] == 0
            for name in ("flow", "ext_seq", "slot", "length", "timestamp", "arrival", "start",
                         "resync"):
                assert got[name] == decision.get(name, 0), f"WRITTEN {name} differs"
            assert got["error"] == int(decision["slot"] in bad_slots)
            if ram is not None and not got["error"]:
                base = decision["slot"] * SLOT_BYTES
                beats = beats_of(decision["length"])
                stored = ram.read(base, beats * BEAT_BYTES)
                assert stored[:decision["length"]] == self.slot_data[index], "slot data differs"
                assert stored[decision["length"]:] == bytes([FILL]) * (
                    beats * BEAT_BYTES - decision["length"]), "strobes wrote past the datagram"
        accepts = [d for d in self.sent if d["kind"] == DEC_ACCEPT]
        assert len(self.aw_log) == len(accepts)
        for aw, decision in zip(self.aw_log, accepts):
            assert aw == {"id": 0, "addr": BUF_BASE + decision["slot"] * SLOT_BYTES,
                          "len": beats_of(decision["length"]) - 1, "size": 6, "burst": 1,
                          "cache": 3, "lock": 0, "prot": 0}
        assert self.write_errors == sum(1 for w in self.written if w["error"])


def random_decisions(tb, rng, count, slots, lengths=None):
    """Queue a mix of accepts, drops and commands, waiting for leg buffer space."""
    async def generate():
        for number in range(count):
            roll = rng.random()
            leg = rng.getrandbits(1)
            length = rng.choice(lengths) if lengths else rng.choice(
                [40, 64, 65, 110, 128, 1000, 1500, 2048, rng.randint(40, 2048)])
            if roll < 0.08:
                tb.command(rng.choice([FLOW_CMD_ENABLE, FLOW_CMD_DISABLE]), rng.randrange(512))
                continue
            await tb.wait_space(leg, length)
            if roll < 0.3:
                tb.packet(DEC_DROP, leg, length, rng=rng)
            else:
                tb.packet(DEC_ACCEPT, leg, length, slot=next(slots), rng=rng,
                          flow=rng.randrange(512), ext_seq=rng.getrandbits(32),
                          timestamp=rng.getrandbits(32), arrival=rng.getrandbits(64),
                          start=int(rng.random() < 0.1), resync=int(rng.random() < 0.1))
            while len(tb.decisions) > 40:
                await ClockCycles(tb.dut.clk_i, 4)
    return generate()


def unique_slots(rng):
    order = list(range(16384))
    rng.shuffle(order)
    return iter(order)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_writes(dut):
    """Accepts, drops and commands with an AXI RAM that never stalls."""
    tb = WriterTb(dut)
    ram = axi_ram(dut)
    await tb.start()
    rng = seeded("writes")
    await random_decisions(tb, rng, 300, unique_slots(rng))
    await tb.drain()
    tb.check(ram)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_stalls(dut):
    """awready and wready stalls, late write responses and WRITTEN backpressure."""
    tb = WriterTb(dut)
    ram = axi_ram(dut)
    rng = seeded("stalls")
    ram.aw_channel.set_pause_generator(pauses(seeded("aw"), 0.4))
    ram.w_channel.set_pause_generator(pauses(seeded("w"), 0.3))
    ram.b_channel.set_pause_generator(pauses(seeded("b"), 0.6))
    tb.written_rng = seeded("written")
    await tb.start()
    await random_decisions(tb, rng, 300, unique_slots(rng))
    await tb.drain()
    tb.check(ram)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_error_response(dut):
    """SLVERR on some slots: WRITTEN carries the error and write_error_o pulses."""
    tb = WriterTb(dut)
    ram = axi_ram(dut)
    rng = seeded("errors")
    slots = unique_slots(rng)
    chosen = list(itertools.islice(slots, 60))
    ram.bad_slots = set(chosen[::4])
    ram.log.setLevel(logging.ERROR)
    ram.b_channel.set_pause_generator(pauses(seeded("b-error"), 0.5))
    await tb.start()
    for slot in chosen:
        leg = rng.getrandbits(1)
        length = rng.choice([40, 200, 2048])
        await tb.wait_space(leg, length)
        tb.packet(DEC_ACCEPT, leg, length, slot=slot, rng=rng, flow=slot % 512)
        if slot % 5 == 0:
            tb.command(FLOW_CMD_DISABLE, slot % 512)
    await tb.drain()
    tb.check(ram, bad_slots=ram.bad_slots)
    assert tb.write_errors == len(ram.bad_slots)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_outstanding_limit(dut):
    """Write responses held back: exactly 128 writes go out, then all complete."""
    tb = WriterTb(dut, own_slave=True)
    tb.b_hold = True
    await tb.start()
    rng = seeded("outstanding")
    slots = unique_slots(rng)
    for number in range(200):
        leg = number % 2
        await tb.wait_space(leg, 40)
        tb.packet(DEC_ACCEPT, leg, 40, slot=next(slots), rng=rng, flow=number)
        if number == 150:
            tb.command(FLOW_CMD_ENABLE, 9)
    await ClockCycles(dut.clk_i, 600)
    assert tb.max_outstanding == MAX_WRITES
    assert len(tb.aw_log) == MAX_WRITES
    assert not tb.written
    tb.b_hold = False
    await tb.drain()
    tb.check()
    assert tb.max_outstanding == MAX_WRITES


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_full_rate(dut):
    """One W beat per cycle for back-to-back packets, and the command order."""
    tb = WriterTb(dut, own_slave=True)
    tb.b_latency = 240
    await tb.start()
    rng = seeded("rate")
    slots = unique_slots(rng)
    for number in range(48):
        tb.packet(DEC_ACCEPT, number % 2, 110, slot=next(slots), rng=rng, flow=number)
    tb.command(FLOW_CMD_DISABLE, 3)
    await tb.drain()
    tb.check()
    span = tb.w_cycles[-1] - tb.w_cycles[0] + 1
    dut._log.info("%d W beats in %d cycles", len(tb.w_cycles), span)
    assert span == len(tb.w_cycles)
    assert tb.written[-1]["is_cmd"] == 1

    # Accept and drop of the other leg: three cycles per pair
    first = len(tb.w_cycles)
    for number in range(24):
        leg = number % 2
        tb.packet(DEC_ACCEPT, leg, 110, slot=next(slots), rng=rng, flow=number)
        tb.packet(DEC_DROP, 1 - leg, 110, rng=rng)
    await tb.drain()
    tb.check()
    span = tb.w_cycles[-1] - tb.w_cycles[first] + 1
    dut._log.info("24 accept and drop pairs: %d W beats in %d cycles", 48, span)
    assert span <= 24 * 3


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_latency(dut):
    """Cycles from a decision to its AW, first W beat and WRITTEN."""
    tb = WriterTb(dut, own_slave=True)
    await tb.start()
    rng = seeded("latency")
    tb.packet(DEC_ACCEPT, 0, 200, slot=5, rng=rng)
    start = tb.cycle + 1
    await tb.drain()
    tb.check()
    dut._log.info("decision to first W beat %d cycles, to WRITTEN %d cycles",
                  tb.w_cycles[0] - start, tb.written_cycles[0] - start)
    assert tb.w_cycles[0] - start == 4


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_reset_in_traffic(dut):
    """Reset with writes in flight, then a decision in the first cycle after it."""
    tb = WriterTb(dut)
    ram = axi_ram(dut)
    ram.b_channel.set_pause_generator(pauses(seeded("b-reset"), 0.5))
    await tb.start()
    rng = seeded("reset")
    slots = unique_slots(rng)
    for number in range(40):
        leg = number % 2
        await tb.wait_space(leg, 600)
        tb.packet(DEC_ACCEPT, leg, 600, slot=next(slots), rng=rng, flow=number)
    await ClockCycles(dut.clk_i, 50)
    assert tb.aw_log and tb.decisions
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 4)
    tb.restart()
    for number in range(30):
        tb.packet(DEC_ACCEPT if number % 3 else DEC_DROP, number % 2, 64 + number * 50,
                  slot=next(slots), rng=rng, flow=number)
    await next_cycle(dut)
    dut.rst_ni.value = 1
    await tb.drain()
    tb.check(ram)
