# =============================================================================
# tb_ptp_regs.py : PTP register and record queue tests
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Deposit, Immediate
from cocotb.triggers import ReadOnly, RisingEdge

from ptp_packages import ENUMS, LAYOUTS, REG_ENUMS, REGS, SIZES

CLOCK_NS = 2
PORTS = 4
EXT_INPUTS = SIZES["EXT_INPUTS"]
SOURCES = 2 * PORTS + EXT_INPUTS
QUEUE_DEPTH = SIZES["RECORD_QUEUE_DEPTH"]
SOURCE_DEPTH = SIZES["SOURCE_QUEUE_DEPTH"]
NS_PER_SEC = 1_000_000_000

# Every wait for the design is bounded, and every test fails after
# WATCHDOG_CYCLES, so a hang is a failure.
HANDSHAKE_CYCLES = 64
WATCHDOG_CYCLES = 400_000
WATCHDOG = {"timeout_time": WATCHDOG_CYCLES * CLOCK_NS, "timeout_unit": "ns"}

OKAY = 0
SLVERR = 2
ALL = 0xFFFF_FFFF

RECORD = LAYOUTS["ptp_record_t"]
TS = LAYOUTS["ptp_ts_t"]
TOD = LAYOUTS["ptp_tod_t"]
PORT_CFG = LAYOUTS["ptp_port_cfg_t"]
CLOCK_CFG = LAYOUTS["ptp_clock_cfg_t"]
PEROUT_CFG = LAYOUTS["ptp_perout_cfg_t"]
EXT_CFG = LAYOUTS["ptp_ext_cfg_t"]
MATCH_CFG = LAYOUTS["ptp_match_cfg_t"]
SERVO_CFG = LAYOUTS["ptp_servo_cfg_t"]
CLOCK_CMD = LAYOUTS["ptp_clock_cmd_t"]
MATCH_EVENTS = LAYOUTS["ptp_match_events_t"]
SERVO_EVENTS = LAYOUTS["ptp_servo_events_t"]
CLOCK_EVENTS = LAYOUTS["ptp_clock_events_t"]
RX_IGNORE = LAYOUTS["ptp_rx_ignore_t"]
CMD = ENUMS["ptp_clock_cmd_e"]
PCNT = REG_ENUMS["ptp_port_counter_e"]
CCNT = REG_ENUMS["ptp_core_counter_e"]

# =============================================================================
# Register map, from the register package
# =============================================================================

R = {name[len("PREG_"):]: value for name, value in REGS.items() if name.startswith("PREG_")}


def port_reg(port, name):
    return R["PORT_BASE"] + R["PORT_STRIDE"] * port + R[name]


def port_counter(port, index):
    return R["COUNTER_BASE"] + REGS["PORT_COUNTER_STRIDE"] * port + 4 * index


def core_counter(index):
    return R["CORE_COUNTER_BASE"] + 4 * index


def reset(name):
    return REGS[f"{name}_RESET"]


# Read-write registers: offset, reset value and writable bits
NOMINAL = SIZES["NOMINAL_INC_RESET"]
RW = {
    R["IRQ_MASK"]: (0, 0xFF),
    R["CLOCK_SEC_HI"]: (0, 0xFFFF),
    R["CLOCK_SEC_LO"]: (0, ALL),
    R["CLOCK_NS"]: (0, 0x3FFF_FFFF),
    R["CLOCK_FRAC"]: (0, ALL),
    R["NOMINAL_INC_HI"]: (NOMINAL >> 32, 0xFF),
    R["NOMINAL_INC_LO"]: (NOMINAL & ALL, ALL),
    R["FREQ"]: (0, ALL),
    R["FREQ_MAX"]: (reset("FREQ_MAX"), 0x1FF_FFFF),
    R["PPS_WIDTH"]: (reset("PPS_WIDTH"), 0xFFFF),
    R["PEROUT_SEC_HI"]: (0, 0xFFFF),
    R["PEROUT_SEC_LO"]: (0, ALL),
    R["PEROUT_NS"]: (0, 0x3FFF_FFFF),
    R["PEROUT_PERIOD_NS"]: (0, ALL),
    R["PEROUT_PERIOD_FRAC"]: (0, ALL),
    R["PEROUT_WIDTH"]: (0, 0xFFFF),
    R["EXT_CTRL"]: (0, 0x3),
    R["EXT_CORR0_LO"]: (0, ALL),
    R["EXT_CORR0_HI"]: (0, 0xFF),
    R["EXT_CORR1_LO"]: (0, ALL),
    R["EXT_CORR1_HI"]: (0, 0xFF),
    R["SERVO_CTRL"]: (0, 0x3),
    R["SLAVE_PORT"]: (0, 0x7),
    R["DOMAIN"]: (0, 0xFF),
    R["PARENT_ID_HI"]: (0, ALL),
    R["PARENT_ID_LO"]: (0, ALL),
    R["PARENT_PORT"]: (0, 0xFFFF),
    R["OWN_ID_HI"]: (0, ALL),
    R["OWN_ID_LO"]: (0, ALL),
    R["OWN_PORT"]: (0, 0xFFFF),
    R["SERVO_KP"]: (reset("SERVO_KP"), 0xFFFF),
    R["SERVO_KI"]: (reset("SERVO_KI"), 0xFFFF),
    R["SERVO_SHIFT"]: (reset("SERVO_SHIFT"), 0x73F),
    R["STEP_THRESHOLD"]: (reset("STEP_THRESHOLD"), ALL),
    R["LOCK_THRESHOLD"]: (reset("LOCK_THRESHOLD"), ALL),
    R["UNLOCK_THRESHOLD"]: (reset("UNLOCK_THRESHOLD"), ALL),
    R["OUTLIER_THRESHOLD"]: (reset("OUTLIER_THRESHOLD"), ALL),
    R["LOCK_COUNT"]: (reset("LOCK_COUNT"), 0xFF),
    R["HOLDOVER_TIMEOUT"]: (reset("HOLDOVER_TIMEOUT"), ALL),
    R["INITIAL_DELAY"]: (0, ALL),
}
for _port in range(PORTS):
    RW[port_reg(_port, "PORT_CTRL")] = (0, 0x1F)
    RW[port_reg(_port, "PORT_RX_CORR_LO")] = (0, ALL)
    RW[port_reg(_port, "PORT_RX_CORR_HI")] = (0, 0xFF)
    RW[port_reg(_port, "PORT_TX_CORR_LO")] = (0, ALL)
    RW[port_reg(_port, "PORT_TX_CORR_HI")] = (0, 0xFF)

# Read-only registers with their reset values while the inputs are zero
RO = {
    R["ID"]: REGS["PTP_ID_VALUE"],
    R["VERSION"]: REGS["PTP_VERSION_VALUE"],
    R["CONFIG"]: PORTS << REGS["CONFIG_PORTS_LSB"],
    R["IRQ_STATUS"]: 0,
    R["CLOCK_CMD"]: 0,
    R["EPOCH"]: 0,
    R["PEROUT_CTRL"]: 0,
    R["RECORD_STATUS"]: 0,
}
for _name in ("SNAP_SEC_HI", "SNAP_SEC_LO", "SNAP_NS", "SNAP_FRAC", "SNAP_SYS_HI",
              "SNAP_SYS_MID", "SNAP_SYS_FRAC", "SERVO_STATUS", "SERVO_OFFSET_HI",
              "SERVO_OFFSET_LO", "SERVO_DELAY_HI", "SERVO_DELAY_LO", "SERVO_FREQ",
              "SERVO_INTEGRAL"):
    RO[R[_name]] = 0
for _word in range(SIZES["RECORD_WORDS"]):
    RO[R["RECORD_WORD0"] + 4 * _word] = 0
for _port in range(PORTS):
    for _index in range(REGS["PORT_COUNTERS"]):
        RO[port_counter(_port, _index)] = 0
for _index in range(REGS["CORE_COUNTERS"]):
    RO[core_counter(_index)] = 0

MATCH_REGISTERS = [R[name] for name in ("SLAVE_PORT", "DOMAIN", "PARENT_ID_HI", "PARENT_ID_LO",
                                        "PARENT_PORT", "OWN_ID_HI", "OWN_ID_LO", "OWN_PORT")]


def unmapped_offsets():
    """A sample of word offsets that hold no register."""
    mapped = set(RW) | set(RO)
    offsets = {0x00C, 0x018, 0x064, 0x06C, 0x074, 0x09C, 0x0B4, 0x0FC, 0x24C, 0x25C, 0x27C,
               0x324, 0x3FC, 0x800, 0xFFFC}
    for port in range(PORTS, SIZES["MAX_PORTS"]):
        offsets |= {port_reg(port, "PORT_CTRL"), port_counter(port, 0)}
    for port in range(PORTS):
        offsets |= {port_reg(port, "PORT_TX_CORR_HI") + 4, port_counter(port, 13)}
    offsets.add(core_counter(REGS["CORE_COUNTERS"]))
    assert not offsets & mapped
    return sorted(offsets)


# =============================================================================
# Records
# =============================================================================

def source_of(index):
    """Source kind and index of a record source number."""
    if index < PORTS:
        return ENUMS["ptp_source_e"]["SRC_RX"], index
    if index < 2 * PORTS:
        return ENUMS["ptp_source_e"]["SRC_TX"], index - PORTS
    return ENUMS["ptp_source_e"]["SRC_EXT"], index - 2 * PORTS


def random_record(rng, source, serial):
    kind, index = source_of(source)
    stamp = TS.pack(sec=rng.getrandbits(48), ns=rng.randrange(NS_PER_SEC),
                    frac=rng.getrandbits(16))
    return RECORD.pack(source=kind, index=index, msg_type=rng.getrandbits(4),
                       domain=rng.getrandbits(8), seq_id=serial & 0xFFFF,
                       source_port=rng.getrandbits(80), stamp=stamp)


def record_words(record):
    fields = RECORD.unpack(record)
    stamp = TS.unpack(fields["stamp"])
    return [
        (1 << 31) | (fields["source"] << 20) | (fields["index"] << 16) | (fields["domain"] << 8)
        | fields["msg_type"],
        ((fields["source_port"] & 0xFFFF) << 16) | fields["seq_id"],
        fields["source_port"] >> 48,
        (fields["source_port"] >> 16) & ALL,
        stamp["sec"] >> 32,
        stamp["sec"] & ALL,
        stamp["ns"],
        stamp["frac"],
    ]


def record_source(record):
    fields = RECORD.unpack(record)
    kind, index = fields["source"], fields["index"]
    if kind == ENUMS["ptp_source_e"]["SRC_RX"]:
        return index
    if kind == ENUMS["ptp_source_e"]["SRC_TX"]:
        return PORTS + index
    return 2 * PORTS + index


class RecordModel:
    """The source queues, the round-robin move and the fill of the record
    queue, cycle by cycle."""

    def __init__(self):
        self.sources = [deque() for _ in range(SOURCES)]
        self.after_last = 0
        self.fill = 0
        self.expected = [deque() for _ in range(SOURCES)]
        self.drops = [0] * SOURCES

    def cycle(self, valid, records, pop):
        drops = [bool(valid >> source & 1) and len(self.sources[source]) == SOURCE_DEPTH
                 for source in range(SOURCES)]
        if self.fill < QUEUE_DEPTH:
            waiting = [source for source in range(SOURCES) if self.sources[source]]
            if waiting:
                later = [source for source in waiting if source >= self.after_last]
                granted = (later or waiting)[0]
                self.sources[granted].popleft()
                self.after_last = granted + 1
                self.fill += 1
        self.fill -= int(pop)
        for source in range(SOURCES):
            if valid >> source & 1:
                if drops[source]:
                    self.drops[source] += 1
                else:
                    self.sources[source].append(records[source])
                    self.expected[source].append(records[source])
        return drops

    def read(self, words):
        """Check a record read from the queue against its source's order."""
        source = record_source_from_words(words)
        assert self.expected[source], f"record of source {source} that was never accepted"
        want = self.expected[source].popleft()
        assert words == record_words(want), (
            f"source {source}: read {[hex(word) for word in words]} "
            f"expected {[hex(word) for word in record_words(want)]}")

    def outstanding(self):
        return sum(len(queue) for queue in self.expected)


def record_source_from_words(words):
    kind = words[0] >> 20 & 3
    index = words[0] >> 16 & 7
    if kind == ENUMS["ptp_source_e"]["SRC_RX"]:
        return index
    if kind == ENUMS["ptp_source_e"]["SRC_TX"]:
        return PORTS + index
    return 2 * PORTS + index


# =============================================================================
# Testbench
# =============================================================================

class Bench:

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.commands = []
        self.clears = []
        self.arms = []
        self.disarms = []
        self.bvalid_rises = []
        self.records = RecordModel()
        self.record_check = True
        self.source_valid = 0
        self.source_records = [0] * SOURCES
        self.serial = 0

    # Start and reset -------------------------------------------------------

    def drive_idle(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_awaddr",
                     "s_axil_araddr", "s_axil_wdata", "s_axil_awprot", "s_axil_arprot",
                     "perout_armed_i", "epoch_i", "snapshot_tod_i", "snapshot_sys_i",
                     "servo_state_i", "filter_loaded_i", "offset_i", "delay_i", "integral_i",
                     "servo_freq_i", "in_valid_i", "in_record_i", "rx_event_i", "rx_general_i",
                     "rx_ignore_i", "tx_event_i", "tx_one_step_i", "tx_one_step_ethernet_i",
                     "tx_reset_drop_i", "match_events_i", "servo_events_i", "clock_events_i",
                     "ext_event_i"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1

    async def start(self):
        # Reset is asserted before the first edge, because the state starts
        # random and the assertions are enabled outside reset
        dut = self.dut
        dut.rst_ni.set(Immediate(0))
        dut.clk_i.set(Immediate(0))
        self.drive_idle()
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk_i)

    async def monitor(self):
        """Per-cycle observation of pulses, and the record model."""
        dut = self.dut
        bvalid_q = 0
        while True:
            await ReadOnly()
            count = int(dut.record_count_o.value)
            assert count == self.records.fill, (
                f"cycle {self.cycle}: record count {count} expected {self.records.fill}")
            if int(dut.clock_cmd_valid_o.value):
                self.commands.append((self.cycle, CLOCK_CMD.unpack(int(dut.clock_cmd_o.value))))
            if int(dut.match_clear_o.value):
                self.clears.append(self.cycle)
            if int(dut.perout_arm_o.value):
                self.arms.append((self.cycle, PEROUT_CFG.unpack(int(dut.perout_cfg_o.value))))
            if int(dut.perout_disarm_o.value):
                self.disarms.append(self.cycle)
            bvalid = int(dut.s_axil_bvalid.value)
            if bvalid and not bvalid_q:
                self.bvalid_rises.append(self.cycle)
            bvalid_q = bvalid

            valid = int(dut.in_valid_i.value)
            drops = self.records.cycle(valid, list(self.source_records), int(dut.pop_o.value))
            if self.record_check:
                observed = int(dut.record_drop_o.value)
                want = sum(1 << source for source, drop in enumerate(drops) if drop)
                assert observed == want, f"cycle {self.cycle}: drops {observed:#x} expected {want:#x}"
            await RisingEdge(dut.clk_i)
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # Bus -------------------------------------------------------------------

    async def _handshake(self, valid, ready):
        for _ in range(HANDSHAKE_CYCLES):
            await ReadOnly()
            taken = int(ready.value)
            await RisingEdge(self.dut.clk_i)
            if taken:
                valid.value = 0
                return
        raise AssertionError(f"{ready._name} low for {HANDSHAKE_CYCLES} cycles")

    async def write(self, address, data, strobe=0xF, expect=OKAY):
        """One write with AW and W together. Returns the cycle in which they
        were presented."""
        dut = self.dut
        presented = self.cycle
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_wvalid.value = 1
        for _ in range(HANDSHAKE_CYCLES):
            await ReadOnly()
            aw = int(dut.s_axil_awready.value) and int(dut.s_axil_awvalid.value)
            w = int(dut.s_axil_wready.value) and int(dut.s_axil_wvalid.value)
            await RisingEdge(dut.clk_i)
            if aw:
                dut.s_axil_awvalid.value = 0
            if w:
                dut.s_axil_wvalid.value = 0
            if (aw or not int(dut.s_axil_awvalid.value)) and (w or not int(dut.s_axil_wvalid.value)):
                break
        else:
            raise AssertionError("write address or data not taken")
        response = await self._response("b")
        assert response == expect, f"write {address:#06x}: response {response} expected {expect}"
        return presented

    async def read(self, address, expect=OKAY):
        dut = self.dut
        dut.s_axil_araddr.value = address
        dut.s_axil_arvalid.value = 1
        await self._handshake(dut.s_axil_arvalid, dut.s_axil_arready)
        data, response = await self._response("r")
        assert response == expect, f"read {address:#06x}: response {response} expected {expect}"
        return data

    async def _response(self, channel):
        dut = self.dut
        for _ in range(HANDSHAKE_CYCLES):
            await ReadOnly()
            if int(getattr(dut, f"s_axil_{channel}valid").value):
                if channel == "b":
                    response = int(dut.s_axil_bresp.value)
                else:
                    response = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
                await RisingEdge(dut.clk_i)
                return response
            await RisingEdge(dut.clk_i)
        raise AssertionError(f"no {channel} response within {HANDSHAKE_CYCLES} cycles")

    # Records ---------------------------------------------------------------

    def present(self, sources):
        """Drive a record on each source of the list in this cycle."""
        valid = 0
        packed = 0
        for source in sources:
            self.serial += 1
            record = random_record(self.rng, source, self.serial)
            self.source_records[source] = record
            valid |= 1 << source
        for source in range(SOURCES):
            packed |= self.source_records[source] << (RECORD.width * source)
        self.source_valid = valid
        self.dut.in_valid_i.value = valid
        self.dut.in_record_i.value = packed

    async def push(self, sources):
        self.present(sources)
        await RisingEdge(self.dut.clk_i)
        self.present([])

    async def read_record(self):
        """Read the eight words, word 0 first. None when the queue was empty."""
        words = [await self.read(R["RECORD_WORD0"] + 4 * word) for word in range(8)]
        if not words[0] >> 31:
            assert words == [0] * 8, f"empty read returned {[hex(word) for word in words]}"
            return None
        self.records.read(words)
        return words

    async def drain(self):
        read = 0
        for _ in range(QUEUE_DEPTH + SOURCES * SOURCE_DEPTH + 8):
            words = await self.read_record()
            if words is None and self.records.fill == 0 and not any(self.records.sources):
                break
            read += int(words is not None)
        assert self.records.outstanding() == 0, f"{self.records.outstanding()} records never read"
        return read

    # Pulses ------------------------------------------------------------------

    async def pulse(self, signal, value):
        signal.value = value
        await RisingEdge(self.dut.clk_i)
        signal.value = 0

    async def write_with_pulse(self, address, data, signal, value, offset):
        """A write whose address and data are presented together in cycle 0,
        with a one-cycle pulse on signal in cycle offset. Both are taken at
        once, because the bus is idle."""
        dut = self.dut
        for step in range(min(0, offset), max(0, offset) + 1):
            if step == offset:
                signal.value = value
            if step == 0:
                dut.s_axil_awaddr.value = address
                dut.s_axil_awvalid.value = 1
                dut.s_axil_wdata.value = data
                dut.s_axil_wstrb.value = 0xF
                dut.s_axil_wvalid.value = 1
                await ReadOnly()
                assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
            await RisingEdge(dut.clk_i)
            if step == offset:
                signal.value = 0
            if step == 0:
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
        assert await self._response("b") == OKAY


def merged(old, data, strobe, mask):
    lanes = 0
    for lane in range(4):
        if strobe >> lane & 1:
            lanes |= 0xFF << (8 * lane)
    return ((old & ~lanes) | (data & lanes)) & mask


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


# =============================================================================
# Reset and access
# =============================================================================

@cocotb.test(**WATCHDOG)
async def test_reset_values(dut):
    """Every register reads its reset value, and offsets without a register answer SLVERR."""
    bench = Bench(dut)
    await bench.start()
    for address, (value, _) in sorted(RW.items()):
        assert await bench.read(address) == value, f"{address:#06x}"
    for address, value in sorted(RO.items()):
        assert await bench.read(address) == value, f"{address:#06x}"
    for address in unmapped_offsets():
        assert await bench.read(address, expect=SLVERR) == 0, f"{address:#06x}"
        await bench.write(address, ALL, expect=SLVERR)

    clock = CLOCK_CFG.unpack(int(dut.clock_cfg_o.value))
    assert clock["nominal_inc"] == NOMINAL
    assert clock["freq_max"] == reset("FREQ_MAX")
    assert clock["pps_width"] == reset("PPS_WIDTH")
    assert clock["servo_enable"] == 0
    servo = SERVO_CFG.unpack(int(dut.servo_cfg_o.value))
    assert servo["kp"] == reset("SERVO_KP") and servo["ki"] == reset("SERVO_KI")
    assert servo["lock_count"] == reset("LOCK_COUNT")
    assert int(dut.port_cfg_o.value) == 0 and int(dut.irq_o.value) == 0
    assert not bench.commands and not bench.clears and not bench.arms


@cocotb.test(**WATCHDOG)
async def test_first_cycle_after_reset(dut):
    """Nothing is taken in reset, and an access presented then is taken in the first cycle after it."""
    bench = Bench(dut)
    dut.rst_ni.set(Immediate(0))
    dut.clk_i.set(Immediate(0))
    bench.drive_idle()
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
    dut.s_axil_araddr.value = R["NOMINAL_INC_LO"]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = R["PPS_WIDTH"]
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 1234
    dut.s_axil_wvalid.value = 1
    for _ in range(6):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.s_axil_awready.value) and not int(dut.s_axil_wready.value)
        assert not int(dut.s_axil_arready.value)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value) and int(dut.s_axil_awready.value)
    assert int(dut.s_axil_wready.value)
    await RisingEdge(dut.clk_i)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    cocotb.start_soon(bench.monitor())
    assert await bench._response("b") == OKAY
    # The read waited for the write of the same cycle, and the register it
    # reads is another one, so it returns its reset value
    data, response = await bench._response("r")
    assert response == OKAY and data == NOMINAL & ALL
    assert await bench.read(R["PPS_WIDTH"]) == 1234


@cocotb.test(**WATCHDOG)
async def test_read_write(dut):
    """Each read-write register takes its writable bits by byte lane; read-only ones ignore writes."""
    bench = Bench(dut)
    await bench.start()
    values = {address: value for address, (value, _) in RW.items()}
    for round_index in range(3):
        for address in sorted(RW, key=lambda _: bench.rng.random()):
            _, mask = RW[address]
            data = bench.rng.getrandbits(32)
            strobe = 0xF if round_index == 0 else bench.rng.randrange(16)
            if address == R["SLAVE_PORT"]:
                data = bench.rng.randrange(PORTS)
            if address == R["FREQ_MAX"]:
                data = bench.rng.randrange((1 << 24) + 1)
            want = merged(values[address], data, strobe, mask)
            if address == R["SLAVE_PORT"] and want >= PORTS:
                continue
            if address == R["FREQ_MAX"] and want > 1 << 24:
                continue
            await bench.write(address, data, strobe)
            values[address] = want
        for address in sorted(RW):
            assert await bench.read(address) == values[address], f"{address:#06x}"

    for address in (R["ID"], R["VERSION"], R["CONFIG"], R["EPOCH"], R["SERVO_STATUS"],
                    R["RECORD_STATUS"], R["SNAP_NS"]):
        before = await bench.read(address)
        await bench.write(address, ALL)
        assert await bench.read(address) == before

    # The configuration outputs follow the registers
    def value64(high, low):
        return values[R[high]] << 32 | values[R[low]]

    for port in range(PORTS):
        config = PORT_CFG.unpack(int(dut.port_cfg_o.value) >> (PORT_CFG.width * port))
        ctrl = values[port_reg(port, "PORT_CTRL")]
        assert config["rx_enable"] == ctrl >> REGS["PORT_CTRL_RX_ENABLE"] & 1
        assert config["tx_enable"] == ctrl >> REGS["PORT_CTRL_TX_ENABLE"] & 1
        assert config["ethernet"] == ctrl >> REGS["PORT_CTRL_ETHERNET"] & 1
        assert config["udp_ipv4"] == ctrl >> REGS["PORT_CTRL_UDP_IPV4"] & 1
        assert config["one_step"] == ctrl >> REGS["PORT_CTRL_ONE_STEP"] & 1
        assert config["rx_correction"] == (values[port_reg(port, "PORT_RX_CORR_HI")] << 32
                                           | values[port_reg(port, "PORT_RX_CORR_LO")])
        assert config["tx_correction"] == (values[port_reg(port, "PORT_TX_CORR_HI")] << 32
                                           | values[port_reg(port, "PORT_TX_CORR_LO")])
    clock = CLOCK_CFG.unpack(int(dut.clock_cfg_o.value))
    assert clock["nominal_inc"] == value64("NOMINAL_INC_HI", "NOMINAL_INC_LO")
    assert clock["freq_max"] == values[R["FREQ_MAX"]]
    assert clock["pps_width"] == values[R["PPS_WIDTH"]]
    assert clock["servo_enable"] == values[R["SERVO_CTRL"]] & 1
    ext = int(dut.ext_cfg_o.value)
    assert ext >> (2 * 40) == values[R["EXT_CTRL"]]
    assert ext & ((1 << 40) - 1) == value64("EXT_CORR0_HI", "EXT_CORR0_LO")
    assert ext >> 40 & ((1 << 40) - 1) == value64("EXT_CORR1_HI", "EXT_CORR1_LO")
    match = MATCH_CFG.unpack(int(dut.match_cfg_o.value))
    assert match["slave_port"] == values[R["SLAVE_PORT"]]
    assert match["domain"] == values[R["DOMAIN"]]
    assert match["parent_port"] == value64("PARENT_ID_HI", "PARENT_ID_LO") << 16 | values[
        R["PARENT_PORT"]]
    assert match["own_port"] == value64("OWN_ID_HI", "OWN_ID_LO") << 16 | values[R["OWN_PORT"]]
    servo = SERVO_CFG.unpack(int(dut.servo_cfg_o.value))
    assert servo["enable"] == values[R["SERVO_CTRL"]] & 1
    assert servo["step_in_lock"] == values[R["SERVO_CTRL"]] >> 1 & 1
    assert servo["kp"] == values[R["SERVO_KP"]] and servo["ki"] == values[R["SERVO_KI"]]
    assert servo["gain_shift"] == values[R["SERVO_SHIFT"]] & 0x3F
    assert servo["filter_shift"] == values[R["SERVO_SHIFT"]] >> 8 & 7
    for name in ("step_threshold", "lock_threshold", "unlock_threshold", "outlier_threshold",
                 "holdover_timeout", "initial_delay", "lock_count"):
        assert servo[name] == values[R[name.upper()]], name
    assert servo["freq_max"] == values[R["FREQ_MAX"]]


@cocotb.test(**WATCHDOG)
async def test_read_and_write_same_cycle(dut):
    """A read presented with a write of the same register returns the written value."""
    bench = Bench(dut)
    await bench.start()
    for value in (0x1234, 0xBEEF):
        dut.s_axil_araddr.value = R["PPS_WIDTH"]
        dut.s_axil_arvalid.value = 1
        dut.s_axil_awaddr.value = R["PPS_WIDTH"]
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        await RisingEdge(dut.clk_i)
        dut.s_axil_arvalid.value = 0
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        assert await bench._response("b") == OKAY
        data, response = await bench._response("r")
        assert response == OKAY and data == value


# =============================================================================
# Clock commands
# =============================================================================

@cocotb.test(**WATCHDOG)
async def test_clock_commands(dut):
    """SET, STEP, FREQ and SNAPSHOT reach the clock when bvalid rises; refused ones answer SLVERR and do nothing."""
    bench = Bench(dut)
    await bench.start()
    steps = 0

    async def command(code, expect=OKAY, strobe=0xF):
        before = len(bench.commands)
        await bench.write(R["CLOCK_CMD"], code, strobe, expect=expect)
        await bench.cycles(2)
        new = bench.commands[before:]
        if expect != OKAY or not strobe & 1:
            assert not new, f"command {code} issued: {new}"
            return None
        assert len(new) == 1, f"command {code}: {len(new)} pulses"
        assert new[0][0] == bench.bvalid_rises[-1], "command not in the cycle bvalid rises"
        return new[0][1]

    for _ in range(20):
        sec = bench.rng.getrandbits(48)
        ns = bench.rng.choice((0, NS_PER_SEC - 1, bench.rng.randrange(NS_PER_SEC),
                               NS_PER_SEC, (1 << 30) - 1))
        frac = bench.rng.getrandbits(32)
        await bench.write(R["CLOCK_SEC_HI"], sec >> 32)
        await bench.write(R["CLOCK_SEC_LO"], sec & ALL)
        await bench.write(R["CLOCK_NS"], ns)
        await bench.write(R["CLOCK_FRAC"], frac)
        for code in (CMD["CLOCK_CMD_SET"], CMD["CLOCK_CMD_STEP"]):
            issued = await command(code, expect=OKAY if ns < NS_PER_SEC else SLVERR)
            if issued:
                steps += 1
                assert issued["cmd"] == code
                assert TOD.unpack(issued["value"]) == {"sec": sec, "ns": ns, "frac": frac}

    # A command without byte lane 0 does nothing
    await bench.write(R["CLOCK_NS"], 5)
    await command(CMD["CLOCK_CMD_SET"], strobe=0xE)

    # Snapshot registers show the clock's held snapshot
    issued = await command(CMD["CLOCK_CMD_SNAPSHOT"])
    assert issued["cmd"] == CMD["CLOCK_CMD_SNAPSHOT"]
    tod = TOD.pack(sec=0x1234_5678_9ABC, ns=999_999_999, frac=0x8000_0001)
    sys_time = bench.rng.getrandbits(80)
    dut.snapshot_tod_i.value = tod
    dut.snapshot_sys_i.value = sys_time
    await bench.cycles(1)
    assert await bench.read(R["SNAP_SEC_HI"]) == 0x1234
    assert await bench.read(R["SNAP_SEC_LO"]) == 0x5678_9ABC
    assert await bench.read(R["SNAP_NS"]) == 999_999_999
    assert await bench.read(R["SNAP_FRAC"]) == 0x8000_0001
    assert await bench.read(R["SNAP_SYS_HI"]) == sys_time >> 64
    assert await bench.read(R["SNAP_SYS_MID"]) == sys_time >> 32 & ALL
    assert await bench.read(R["SNAP_SYS_FRAC"]) == sys_time & ALL

    # FREQ only while the servo is disabled
    word = 0xFFF0_0000
    await bench.write(R["FREQ"], word)
    issued = await command(CMD["CLOCK_CMD_FREQ"])
    assert issued["cmd"] == CMD["CLOCK_CMD_FREQ"] and issued["freq"] == word
    await bench.write(R["SERVO_CTRL"], 1 << REGS["SERVO_CTRL_ENABLE"])
    await bench.write(R["FREQ"], 0x100)
    await command(CMD["CLOCK_CMD_FREQ"], expect=SLVERR)
    assert await bench.read(R["FREQ"]) == 0x100
    await bench.write(R["SERVO_CTRL"], 0)
    issued = await command(CMD["CLOCK_CMD_FREQ"])
    assert issued["freq"] == 0x100

    # FREQ_MAX up to 2^24; a larger value is refused and changes nothing
    # Bits above the field are ignored, as in every register
    for value, expect in ((1 << 24, OKAY), ((1 << 24) + 1, SLVERR), (0x1FF_FFFF, SLVERR),
                          (5, OKAY), (ALL, SLVERR), (0xA500_0000, OKAY)):
        before = await bench.read(R["FREQ_MAX"])
        await bench.write(R["FREQ_MAX"], value, expect=expect)
        after = value & RW[R["FREQ_MAX"]][1] if expect == OKAY else before
        assert await bench.read(R["FREQ_MAX"]) == after

    # Epoch
    dut.epoch_i.value = 9
    await bench.cycles(1)
    assert await bench.read(R["EPOCH"]) == 9

    await bench.cycles(4)
    assert await bench.read(core_counter(CCNT["CCNT_SW_STEPS"])) == steps


# =============================================================================
# Periodic output
# =============================================================================

@cocotb.test(**WATCHDOG)
async def test_periodic_output(dut):
    """ARM captures the staged settings when they are valid; invalid ones answer SLVERR."""
    bench = Bench(dut)
    await bench.start()
    arm = 1 << REGS["PEROUT_CTRL_ARM"]
    disarm = 1 << REGS["PEROUT_CTRL_DISARM"]

    async def stage(sec, ns, period, num, den, width):
        await bench.write(R["PEROUT_SEC_HI"], sec >> 32)
        await bench.write(R["PEROUT_SEC_LO"], sec & ALL)
        await bench.write(R["PEROUT_NS"], ns)
        await bench.write(R["PEROUT_PERIOD_NS"], period)
        await bench.write(R["PEROUT_PERIOD_FRAC"], num | den << 16)
        await bench.write(R["PEROUT_WIDTH"], width)

    cases = [
        ((5, 100, 33_366_666, 2, 3, 10), OKAY),
        ((5, 100, 1_000_000_000, 0, 0, 48_000), OKAY),
        ((0, 0, 0, 1, 2, 1), OKAY),
        ((0, 0, 100, 0, 0, 0), OKAY),
        ((5, 100, 1000, 3, 3, 10), SLVERR),
        ((5, 100, 1000, 4, 3, 10), SLVERR),
        ((5, 100, 1000, 1, 0, 10), SLVERR),
        ((5, 100, 0, 0, 7, 10), SLVERR),
        ((5, NS_PER_SEC, 1000, 0, 0, 10), SLVERR),
    ]
    for settings, expect in cases:
        await stage(*settings)
        before = len(bench.arms)
        await bench.write(R["PEROUT_CTRL"], arm, expect=expect)
        await bench.cycles(2)
        if expect == OKAY:
            assert len(bench.arms) == before + 1
            cycle, config = bench.arms[-1]
            assert cycle == bench.bvalid_rises[-1]
            sec, ns, period, num, den, width = settings
            assert config == {"start_sec": sec, "start_ns": ns, "period_ns": period,
                              "period_num": num, "period_den": den, "width": width}
        else:
            assert len(bench.arms) == before, f"{settings} armed"

    # Staged settings do not reach the running output until the next ARM
    armed = PEROUT_CFG.unpack(int(dut.perout_cfg_o.value))
    await stage(9, 9, 9, 0, 0, 9)
    assert PEROUT_CFG.unpack(int(dut.perout_cfg_o.value)) == armed

    # DISARM, and ARM together with DISARM
    await bench.write(R["PEROUT_CTRL"], disarm)
    await bench.cycles(2)
    assert bench.disarms and bench.disarms[-1] == bench.bvalid_rises[-1]
    arms, disarms = len(bench.arms), len(bench.disarms)
    await bench.write(R["PEROUT_CTRL"], arm | disarm, expect=SLVERR)
    await bench.write(R["PEROUT_CTRL"], arm, strobe=0xE)
    await bench.cycles(2)
    assert len(bench.arms) == arms and len(bench.disarms) == disarms

    dut.perout_armed_i.value = 1
    await bench.cycles(1)
    assert await bench.read(R["PEROUT_CTRL"]) == 1 << REGS["PEROUT_CTRL_ARMED"]


# =============================================================================
# Matcher and servo
# =============================================================================

@cocotb.test(**WATCHDOG)
async def test_matcher_clear(dut):
    """Every write of the slave port, domain and identities pulses one clear; no other write does."""
    bench = Bench(dut)
    await bench.start()
    for address in MATCH_REGISTERS:
        before = len(bench.clears)
        data = bench.rng.randrange(PORTS) if address == R["SLAVE_PORT"] else bench.rng.getrandbits(32)
        await bench.write(address, data)
        await bench.cycles(2)
        assert len(bench.clears) == before + 1, f"{address:#06x}"
        assert bench.clears[-1] == bench.bvalid_rises[-1]
    before = len(bench.clears)
    for address in (R["SERVO_CTRL"], R["SERVO_KP"], R["LOCK_COUNT"], R["IRQ_MASK"],
                    port_reg(0, "PORT_CTRL")):
        await bench.write(address, 1)
    for port in range(PORTS, 8):
        await bench.write(R["SLAVE_PORT"], port, expect=SLVERR)
    await bench.cycles(2)
    assert len(bench.clears) == before


@cocotb.test(**WATCHDOG)
async def test_servo_status(dut):
    """Status registers show the servo; reading a HI half holds its LO half."""
    bench = Bench(dut)
    await bench.start()
    for state in ENUMS["ptp_servo_state_e"].values():
        loaded = bench.rng.getrandbits(1)
        dut.servo_state_i.value = state
        dut.filter_loaded_i.value = loaded
        await bench.cycles(1)
        status = await bench.read(R["SERVO_STATUS"])
        assert status == state << REGS["SERVO_STATUS_STATE_LSB"] | loaded << REGS[
            "SERVO_STATUS_LOADED"]
    for _ in range(4):
        offset, delay = bench.rng.getrandbits(64), bench.rng.getrandbits(64)
        integral, freq = bench.rng.getrandbits(32), bench.rng.getrandbits(32)
        dut.offset_i.value = offset
        dut.delay_i.value = delay
        dut.integral_i.value = integral
        dut.servo_freq_i.value = freq
        await bench.cycles(1)
        assert await bench.read(R["SERVO_OFFSET_HI"]) == offset >> 32
        dut.offset_i.value = bench.rng.getrandbits(64)
        assert await bench.read(R["SERVO_OFFSET_LO"]) == offset & ALL
        assert await bench.read(R["SERVO_DELAY_HI"]) == delay >> 32
        dut.delay_i.value = bench.rng.getrandbits(64)
        assert await bench.read(R["SERVO_DELAY_LO"]) == delay & ALL
        assert await bench.read(R["SERVO_INTEGRAL"]) == integral
        assert await bench.read(R["SERVO_FREQ"]) == freq


# =============================================================================
# Counters
# =============================================================================

PORT_EVENTS = {
    "PCNT_RX_EVENT": ("rx_event_i", None),
    "PCNT_RX_GENERAL": ("rx_general_i", None),
    "PCNT_RX_IGN_MAC_ERROR": ("rx_ignore_i", "mac_error"),
    "PCNT_RX_IGN_SHORT": ("rx_ignore_i", "short_frame"),
    "PCNT_RX_IGN_HEADER": ("rx_ignore_i", "bad_header"),
    "PCNT_RX_IGN_VERSION": ("rx_ignore_i", "bad_version"),
    "PCNT_RX_IGN_TRANSPORT": ("rx_ignore_i", "transport_off"),
    "PCNT_TX_EVENT": ("tx_event_i", None),
    "PCNT_TX_ONE_STEP": ("tx_one_step_i", None),
    "PCNT_TX_ONE_STEP_ETH": ("tx_one_step_ethernet_i", None),
    "PCNT_TX_RESET_DROP": ("tx_reset_drop_i", None),
}

CORE_EVENTS = {
    "CCNT_SYNC_REPLACED": ("match_events_i", MATCH_EVENTS, "sync_replaced"),
    "CCNT_FOLLOW_UP_UNMATCHED": ("match_events_i", MATCH_EVENTS, "follow_up_unmatched"),
    "CCNT_DELAY_RESP_UNMATCHED": ("match_events_i", MATCH_EVENTS, "delay_resp_unmatched"),
    "CCNT_DELAY_RESP_NO_SYNC": ("match_events_i", MATCH_EVENTS, "delay_resp_no_sync"),
    "CCNT_STALE_EPOCH": ("match_events_i", MATCH_EVENTS, "stale_epoch"),
    "CCNT_SYNC_SAMPLES": ("match_events_i", MATCH_EVENTS, "sync_sample"),
    "CCNT_DELAY_SAMPLES": ("match_events_i", MATCH_EVENTS, "delay_sample"),
    "CCNT_BAD_ORIGIN": ("match_events_i", MATCH_EVENTS, "bad_origin"),
    "CCNT_SERVO_SAMPLES": ("servo_events_i", SERVO_EVENTS, "sample_taken"),
    "CCNT_SAMPLE_REPLACED": ("servo_events_i", SERVO_EVENTS, "sample_replaced"),
    "CCNT_DELAY_OUTLIER": ("servo_events_i", SERVO_EVENTS, "delay_outlier"),
    "CCNT_DELAY_NEGATIVE": ("servo_events_i", SERVO_EVENTS, "delay_negative"),
    "CCNT_FAR_SAMPLES": ("servo_events_i", SERVO_EVENTS, "far_sample"),
    "CCNT_SERVO_STEPS": ("servo_events_i", SERVO_EVENTS, "step"),
    "CCNT_SAMPLE_STALE": ("servo_events_i", SERVO_EVENTS, "sample_stale"),
    "CCNT_RESULT_STALE": ("clock_events_i", CLOCK_EVENTS, "servo_result_stale"),
    "CCNT_STEP_OVERRIDDEN": ("clock_events_i", CLOCK_EVENTS, "servo_step_overridden"),
}


def event_bit(name, port=0):
    """Input signal and bit of a counter's event."""
    if name in PORT_EVENTS:
        signal, field = PORT_EVENTS[name]
        if field is None:
            return signal, port
        low, _ = RX_IGNORE.fields[field]
        return signal, RX_IGNORE.width * port + low
    signal, layout, field = CORE_EVENTS[name]
    return signal, layout.fields[field][0]


def all_event_bits():
    bits = []
    for port in range(PORTS):
        for name in PORT_EVENTS:
            bits.append((port_counter(port, PCNT[name]),) + event_bit(name, port))
    for name in CORE_EVENTS:
        bits.append((core_counter(CCNT[name]),) + event_bit(name))
    return bits


@cocotb.test(**WATCHDOG)
async def test_counters(dut):
    """Random events on every counter at once; a write clears; counts are exact."""
    bench = Bench(dut)
    await bench.start()
    bits = all_event_bits()
    signals = sorted({signal for _, signal, _ in bits})
    counts = {address: 0 for address, _, _ in bits}
    for _ in range(3):
        for _ in range(300):
            driven = {signal: 0 for signal in signals}
            for address, signal, bit in bits:
                if bench.rng.random() < 0.3:
                    driven[signal] |= 1 << bit
                    counts[address] += 1
            for signal, value in driven.items():
                getattr(dut, signal).value = value
            await RisingEdge(dut.clk_i)
        for signal in signals:
            getattr(dut, signal).value = 0
        await bench.cycles(2)
        for address in sorted(counts, key=lambda _: bench.rng.random()):
            assert await bench.read(address) == counts[address], f"{address:#06x}"
        for address in bench.rng.sample(sorted(counts), 12):
            await bench.write(address, bench.rng.getrandbits(32), bench.rng.randrange(16))
            counts[address] = 0
            assert await bench.read(address) == 0

    # Record drops and software steps are counted too (test_record_full and
    # test_clock_commands); every other counter reads zero here
    for port in range(PORTS):
        for index in (PCNT["PCNT_RX_RECORD_DROP"], PCNT["PCNT_TX_RECORD_DROP"]):
            assert await bench.read(port_counter(port, index)) == 0
    for name in ("CCNT_EXT0_RECORD_DROP", "CCNT_EXT1_RECORD_DROP", "CCNT_SW_STEPS"):
        assert await bench.read(core_counter(CCNT[name])) == 0


@cocotb.test(**WATCHDOG)
async def test_counter_write_race(dut):
    """A clear and an increment in one cycle leave 1; an increment just before the clear is lost to it."""
    bench = Bench(dut)
    await bench.start()
    for address, signal, bit in bench.rng.sample(all_event_bits(), 6):
        for offset, want in ((-1, 0), (0, 1), (1, 1)):
            # Three counted events first, so the clear is seen
            for _ in range(3):
                await bench.pulse(getattr(dut, signal), 1 << bit)
            await bench.cycles(2)
            await bench.write_with_pulse(address, 0, getattr(dut, signal), 1 << bit, offset)
            await bench.cycles(3)
            got = await bench.read(address)
            assert got == want, f"{address:#06x} event at {offset}: {got} expected {want}"


@cocotb.test(**WATCHDOG)
async def test_counter_saturation(dut):
    """Counters stop at 0xFFFFFFFF and a write clears them."""
    bench = Bench(dut)
    await bench.start()
    counters = dut.u_regs.u_counters
    for address, signal, bit, position in (
            (core_counter(CCNT["CCNT_SERVO_STEPS"]), *event_bit("CCNT_SERVO_STEPS"),
             ("core", CCNT["CCNT_SERVO_STEPS"])),
            (port_counter(2, PCNT["PCNT_TX_EVENT"]), *event_bit("PCNT_TX_EVENT", 2),
             ("port", 2 * REGS["PORT_COUNTERS"] + PCNT["PCNT_TX_EVENT"]))):
        kind, index = position
        handle = counters.core_count_q if kind == "core" else counters.port_count_q
        await RisingEdge(dut.clk_i)
        value = int(handle.value) & ~(ALL << (32 * index))
        value |= (ALL - 2) << (32 * index)
        handle.value = Deposit(value)
        await RisingEdge(dut.clk_i)
        assert await bench.read(address) == ALL - 2
        for _ in range(6):
            await bench.pulse(getattr(dut, signal), 1 << bit)
        await bench.cycles(2)
        assert await bench.read(address) == ALL
        await bench.write(address, ALL)
        assert await bench.read(address) == 0


@cocotb.test(**WATCHDOG)
async def test_stale_count_of_two(dut):
    """STALE_EPOCH takes both stale drops of one cycle in that cycle, also
    with a clear of the same cycle and at saturation."""
    bench = Bench(dut)
    await bench.start()
    address = core_counter(CCNT["CCNT_STALE_EPOCH"])
    signal, low = event_bit("CCNT_STALE_EPOCH")
    two = 2 << low
    events = getattr(dut, signal)

    # Two in one cycle, then one, then two in back-to-back cycles
    await bench.pulse(events, two)
    await bench.pulse(events, 1 << low)
    for _ in range(20):
        await bench.pulse(events, two)
    await bench.cycles(2)
    assert await bench.read(address) == 43

    # A clear meeting a pair leaves 2
    await bench.write_with_pulse(address, 0, events, two, 0)
    await bench.cycles(3)
    assert await bench.read(address) == 2

    # A pair at or one below saturation stops at 0xFFFFFFFF
    counters = dut.u_regs.u_counters
    index = CCNT["CCNT_STALE_EPOCH"]
    for start in (ALL - 2, ALL - 1, ALL):
        await bench.write(address, 0)
        await RisingEdge(dut.clk_i)
        value = int(counters.core_count_q.value) & ~(ALL << (32 * index))
        counters.core_count_q.value = Deposit(value | start << (32 * index))
        await RisingEdge(dut.clk_i)
        await bench.pulse(events, two)
        await bench.cycles(2)
        assert await bench.read(address) == ALL, f"from {start:#x}"


# =============================================================================
# Interrupt
# =============================================================================

IRQ_SOURCES = {
    "IRQ_SERVO_STATE": ("servo_events_i", SERVO_EVENTS.fields["state_change"][0]),
    "IRQ_SERVO_STEP": ("servo_events_i", SERVO_EVENTS.fields["step"][0]),
    "IRQ_SERVO_UNLOCK": ("servo_events_i", SERVO_EVENTS.fields["unlock"][0]),
    "IRQ_PEROUT_FIRED": ("clock_events_i", CLOCK_EVENTS.fields["perout_fired"][0]),
    "IRQ_PEROUT_DISARMED": ("clock_events_i", CLOCK_EVENTS.fields["perout_disarmed"][0]),
    "IRQ_EXT_EVENT": ("ext_event_i", 1),
}


@cocotb.test(**WATCHDOG)
async def test_interrupt(dut):
    """Sticky status bits, write-1-to-clear by lane, mask, and irq_o one cycle after status and mask."""
    bench = Bench(dut)
    await bench.start()

    async def check_irq():
        for _ in range(4):
            await ReadOnly()
            await RisingEdge(dut.clk_i)
        await ReadOnly()
        status = int(dut.u_regs.irq_status_q.value)
        mask = int(dut.u_regs.irq_mask_q.value)
        assert int(dut.irq_o.value) == int(status & mask != 0)
        await RisingEdge(dut.clk_i)

    status = 0
    for name, (signal, bit) in IRQ_SOURCES.items():
        await bench.pulse(getattr(dut, signal), 1 << bit)
        await bench.cycles(2)
        status |= 1 << REGS[name]
        assert await bench.read(R["IRQ_STATUS"]) == status, name
    assert int(dut.irq_o.value) == 0
    for _ in range(10):
        mask = bench.rng.getrandbits(8)
        await bench.write(R["IRQ_MASK"], mask)
        await check_irq()
    await bench.write(R["IRQ_MASK"], 0xFF)

    # A write of 1 clears its bit, lane 0 only here
    await bench.write(R["IRQ_STATUS"], 0x0000_FF00 | 1 << REGS["IRQ_SERVO_STEP"], strobe=0x2)
    assert await bench.read(R["IRQ_STATUS"]) == status
    await bench.write(R["IRQ_STATUS"], 1 << REGS["IRQ_SERVO_STEP"])
    status &= ~(1 << REGS["IRQ_SERVO_STEP"])
    assert await bench.read(R["IRQ_STATUS"]) == status
    await bench.write(R["IRQ_STATUS"], 0xFF)
    assert await bench.read(R["IRQ_STATUS"]) == 0
    await check_irq()
    assert int(dut.irq_o.value) == 0

    # A set in the cycle of its clear wins; one just before is cleared
    for offset, want in ((-1, 0), (0, 1), (1, 1)):
        signal, bit = IRQ_SOURCES["IRQ_SERVO_STATE"]
        await bench.write(R["IRQ_STATUS"], 0xFF)
        await bench.cycles(2)
        await bench.write_with_pulse(R["IRQ_STATUS"], 1 << REGS["IRQ_SERVO_STATE"],
                                     getattr(dut, signal), 1 << bit, offset)
        await bench.cycles(3)
        got = await bench.read(R["IRQ_STATUS"]) >> REGS["IRQ_SERVO_STATE"] & 1
        assert got == want, f"set at {offset}: {got} expected {want}"

    # RECORD_READY is set again while the queue holds a record
    await bench.write(R["IRQ_STATUS"], 0xFF)
    await bench.push([0])
    await bench.cycles(6)
    ready = 1 << REGS["IRQ_RECORD_READY"]
    assert await bench.read(R["IRQ_STATUS"]) & ready
    await bench.write(R["IRQ_STATUS"], ready)
    assert await bench.read(R["IRQ_STATUS"]) & ready
    await bench.drain()
    await bench.write(R["IRQ_STATUS"], ready)
    assert not await bench.read(R["IRQ_STATUS"]) & ready


# =============================================================================
# Records
# =============================================================================

@cocotb.test(**WATCHDOG)
async def test_record_burst(dut):
    """A record on every source in one cycle, four cycles running, loses nothing and reads out in order per source."""
    bench = Bench(dut)
    await bench.start()
    for _ in range(SOURCE_DEPTH):
        await bench.push(range(SOURCES))
    await bench.cycles(2)
    assert int(dut.record_drop_o.value) == 0
    assert sum(bench.records.drops) == 0
    read = await bench.drain()
    assert read == SOURCE_DEPTH * SOURCES
    assert await bench.read(R["RECORD_WORD0"]) == 0
    for word in range(1, 8):
        assert await bench.read(R["RECORD_WORD0"] + 4 * word) == 0


@cocotb.test(**WATCHDOG)
async def test_record_full(dut):
    """A full record queue, then every source in one cycle until the source queues drop; counters and RECORD_DROP follow."""
    bench = Bench(dut)
    await bench.start()
    for _ in range(QUEUE_DEPTH):
        await bench.push([bench.rng.randrange(SOURCES)])
    await bench.cycles(4)
    assert await bench.read(R["RECORD_STATUS"]) == QUEUE_DEPTH
    for _ in range(SOURCE_DEPTH):
        await bench.push(range(SOURCES))
    await bench.cycles(2)
    assert sum(bench.records.drops) == 0
    assert not await bench.read(R["IRQ_STATUS"]) >> REGS["IRQ_RECORD_DROP"] & 1
    await bench.push(range(SOURCES))
    await bench.push(range(SOURCES))
    await bench.cycles(3)
    assert bench.records.drops == [2] * SOURCES
    assert await bench.read(R["IRQ_STATUS"]) >> REGS["IRQ_RECORD_DROP"] & 1
    for port in range(PORTS):
        assert await bench.read(port_counter(port, PCNT["PCNT_RX_RECORD_DROP"])) == 2
        assert await bench.read(port_counter(port, PCNT["PCNT_TX_RECORD_DROP"])) == 2
    assert await bench.read(core_counter(CCNT["CCNT_EXT0_RECORD_DROP"])) == 2
    assert await bench.read(core_counter(CCNT["CCNT_EXT1_RECORD_DROP"])) == 2
    assert await bench.read(R["RECORD_STATUS"]) == QUEUE_DEPTH
    read = await bench.drain()
    assert read == QUEUE_DEPTH + SOURCE_DEPTH * SOURCES


@cocotb.test(**WATCHDOG)
async def test_record_random(dut):
    """Random records against reads, pops and pushes in the same cycle, drops only at full source queues."""
    bench = Bench(dut)
    await bench.start()
    done = False

    async def traffic():
        while not done:
            rate = bench.rng.choice((0.02, 0.1, 0.6))
            for _ in range(bench.rng.randrange(50, 400)):
                if done:
                    break
                bench.present([source for source in range(SOURCES)
                               if bench.rng.random() < rate])
                await RisingEdge(dut.clk_i)
            bench.present([])

    cocotb.start_soon(traffic())
    reads = 0
    for _ in range(900):
        words = await bench.read_record()
        reads += int(words is not None)
        if bench.rng.random() < 0.05:
            await bench.cycles(bench.rng.randrange(200))
    done = True
    await bench.cycles(2)
    reads += await bench.drain()
    dut._log.info("%d records read, %d dropped", reads, sum(bench.records.drops))
    assert reads > 500
