# =============================================================================
# tb_regs.py : register and statistics tests
# =============================================================================

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sps_h3_table import H3_ROWS  # noqa: E402

CLOCK_NS = 4

# Initialization must finish within 16,384 cycles of reset (doc/interface.rst,
# Section 15). Every test fails after WATCHDOG_CYCLES, so that a wait for the
# design that never ends is a failure and not a hang.
INIT_CYCLES = 16_384
WATCHDOG_CYCLES = 1_000_000
WATCHDOG_NS = WATCHDOG_CYCLES * CLOCK_NS

# =============================================================================
# Register map
# =============================================================================

ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
BUF_BASE_LO = 0x010
BUF_BASE_HI = 0x014
PORT_RATE_LO = 0x018
PORT_RATE_HI = 0x01C
PORT_OVERHEAD = 0x020
EGRESS_LATENCY = 0x024
RESYNC_K = 0x028
STALE_WINDOW = 0x02C
LEG_HOLDOFF = 0x030
MAP_LIMIT = 0x034
IRQ_STATUS = 0x040
IRQ_MASK = 0x044
FLOW_SEL = 0x100
FLOW_CMD = 0x104
FLOW_STATUS = 0x108
FLOW_PARAM0 = 0x140
LK_KEY_IP = 0x200
LK_KEY_PORT = 0x204
LK_ENTRY = 0x208
LK_CMD = 0x20C
LK_STATUS = 0x210
LK_RD_KEY_IP = 0x214
LK_RD_KEY_PORT = 0x218
LK_RD_ENTRY = 0x21C
LK_HASH01 = 0x220
LK_HASH23 = 0x224
CNT_SEL = 0x300
CNT_CMD = 0x304
CNT_STATUS = 0x308
CNT_DATA_LO = 0x30C
CNT_DATA_HI = 0x310

ALL_ONES = 0xFFFF_FFFF

# Address, reset value and writable bits. Read-only registers have no
# writable bits; command registers read as zero.
RW_REGISTERS = {
    CTRL: (0, 0x0000_0001),
    BUF_BASE_LO: (0, 0xFFFF_F800),
    BUF_BASE_HI: (0, 0x0000_FFFF),
    PORT_RATE_LO: (0x147A_E148, ALL_ONES),
    PORT_RATE_HI: (0, 0x0000_3FFF),
    PORT_OVERHEAD: (24, 0x0000_00FF),
    EGRESS_LATENCY: (0, 0x0000_FFFF),
    RESYNC_K: (2, 0x0000_000F),
    STALE_WINDOW: (10_000_000, ALL_ONES),
    LEG_HOLDOFF: (1_000_000, ALL_ONES),
    MAP_LIMIT: (100_000_000, ALL_ONES),
    IRQ_MASK: (0, 0x0000_00FF),
    FLOW_SEL: (0, 0x0000_01FF),
    LK_KEY_IP: (0, ALL_ONES),
    LK_KEY_PORT: (0, 0x0001_FFFF),
    LK_ENTRY: (0, 0x1FF1_33FF),
    CNT_SEL: (0, 0x31FF_010F),
}

FLOW_PARAM_MASKS = [
    0x030F_3FFF, ALL_ONES, 0x00FF_FFFF, 0x3FFF_FFFF, ALL_ONES, 0x0000_3FFF,
    ALL_ONES, 0x0000_3FFF, ALL_ONES, 0xFFF7_0FFF, ALL_ONES, ALL_ONES,
    ALL_ONES, ALL_ONES, ALL_ONES, ALL_ONES, ALL_ONES, 0x0000_003F,
]
for number, mask in enumerate(FLOW_PARAM_MASKS):
    RW_REGISTERS[FLOW_PARAM0 + 4 * number] = (0, mask)

RO_REGISTERS = {
    ID: 0x5350_5331,
    VERSION: 0x0001_0000,
    IRQ_STATUS: 0,
    FLOW_STATUS: 0,
    LK_STATUS: 0,
    LK_RD_KEY_IP: 0,
    LK_RD_KEY_PORT: 0,
    LK_RD_ENTRY: 0,
    LK_HASH01: 0,
    LK_HASH23: 0,
    CNT_STATUS: 0,
    CNT_DATA_LO: 0,
    CNT_DATA_HI: 0,
}

WO_REGISTERS = [FLOW_CMD, LK_CMD, CNT_CMD]

UNMAPPED = [0x038, 0x03C, 0x048, 0x0FC, 0x10C, 0x13C, 0x188, 0x1FC, 0x228, 0x2FC,
            0x314, 0x400, 0x8000, 0xFFFC]

# Commands
OP_WRITE, OP_READ, OP_ENABLE, OP_DISABLE = 1, 2, 3, 4
LK_STAGE, LK_COMMIT, LK_READ, LK_CLEAR = 1, 2, 3, 4
CNT_READ, CNT_READ_CLEAR = 1, 2

# FLOW_STATUS and LK_STATUS bits
ST_ENABLED, ST_BUSY, ST_PENDING, ST_REFUSED = 1, 2, 4, 8
LK_BUSY, LK_FULL = 1 << 8, 1 << 9

# Interrupt bits
IRQ_WRITE_ERROR, IRQ_READ_ERROR, IRQ_RX_OVERFLOW, IRQ_CFG_REFUSED = 0, 1, 2, 3
IRQ_COMMIT_DONE, IRQ_FLOW_DRAINED, IRQ_LATE_LAUNCH, IRQ_OVERDUE = 4, 5, 6, 7

# Counter groups and indices
GROUP_LEG, GROUP_FLOW_LEG, GROUP_FLOW, GROUP_GLOBAL = 0, 1, 2, 3
RXC_BUF_OVERFLOW, RXC_DESC_OVERFLOW, RXC_LOOKUP_MISS, RXC_DISABLED = 9, 10, 12, 13
NUM_LEG_COUNTERS = 14
FLOW_LEG_FIELDS = ["received", "accepted", "duplicate", "late", "too_far", "overrun",
                   "stale", "lost", "out_of_order"]
FC_RESYNC, FC_TS_JUMP, FC_SKIPPED, FC_DISCARDED, FC_FLUSHED = 0, 1, 2, 3, 4
FC_TX_PACKETS, FC_TX_BYTES, FC_OVERDUE, FC_LATE_LAUNCH = 5, 6, 7, 8
GC_WRITE_ERROR, GC_READ_ERROR = 0, 1
COUNTERS_PER_GROUP = [NUM_LEG_COUNTERS, 9, 9, 2]

# FLOW_PARAM layout: register, bit, width, parameter field, field bit
FLOW_PARAM_LAYOUT = [
    (0, 0, 14, "ring_base", 0), (0, 16, 4, "ring_log", 0), (0, 24, 1, "class_two", 0),
    (0, 25, 1, "vlan_en", 0), (1, 0, 32, "tick", 0), (2, 0, 24, "tick", 32),
    (3, 0, 30, "delay", 0), (4, 0, 32, "rate_x", 0), (5, 0, 14, "rate_x", 32),
    (6, 0, 32, "rate_t", 0), (7, 0, 14, "rate_t", 32), (8, 0, 32, "tau", 0),
    (9, 0, 12, "nominal_len", 0), (9, 16, 3, "vlan_pcp", 0), (9, 20, 12, "vlan_vid", 0),
    (10, 0, 32, "dst_mac", 0), (11, 0, 16, "dst_mac", 32), (11, 16, 16, "src_mac", 0),
    (12, 0, 32, "src_mac", 16), (13, 0, 32, "src_ip", 0), (14, 0, 32, "dst_ip", 0),
    (15, 0, 16, "src_port", 0), (15, 16, 16, "dst_port", 0), (16, 0, 32, "ssrc", 0),
    (17, 0, 6, "dscp", 0),
]


# =============================================================================
# Port structures
# =============================================================================

class Layout:
    """Packed structure, fields listed from the most significant."""

    def __init__(self, fields):
        self.width = sum(width for _, width in fields)
        self.position = {}
        lsb = self.width
        for name, width in fields:
            lsb -= width
            self.position[name] = (lsb, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.position[name]
            assert 0 <= value < (1 << width), (name, value)
            word |= value << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1)
                for name, (lsb, width) in self.position.items()}


GLOBAL_CFG = Layout([("rx_enable", 1), ("buf_base", 48), ("port_rate", 46),
                     ("port_overhead", 8), ("egress_latency", 16), ("resync_k", 4),
                     ("stale_window", 32), ("leg_holdoff", 32), ("map_limit", 32)])
FLOW_PARAMS = Layout([("ring_base", 14), ("ring_log", 4), ("tick", 56), ("delay", 30),
                      ("class_two", 1), ("rate_x", 46), ("rate_t", 46), ("tau", 32),
                      ("nominal_len", 12), ("dst_mac", 48), ("src_mac", 48), ("vlan_en", 1),
                      ("vlan_pcp", 3), ("vlan_vid", 12), ("src_ip", 32), ("dst_ip", 32),
                      ("dscp", 6), ("src_port", 16), ("dst_port", 16), ("ssrc", 32)])
FLOW_COMMAND = Layout([("cmd", 2), ("flow", 9)])
LK_ENTRY_T = Layout([("valid", 1), ("key", 49), ("flow", 9)])
LK_STAGE_T = Layout([("way", 2), ("index", 10), ("valid", 1), ("key", 49), ("flow", 9)])
LEG_COUNT = Layout([("leg", 1), ("counter", 4)])
MERGE_COUNT = Layout([("flow", 9), ("leg", 1), ("received", 1), ("accepted", 1),
                      ("duplicate", 1), ("late", 1), ("too_far", 1), ("overrun", 1),
                      ("stale", 1), ("out_of_order", 1), ("lost", 16), ("resync", 1),
                      ("disabled", 1)])
PLAYOUT_COUNT = Layout([("flow", 9), ("ts_jump", 1), ("skipped", 16), ("discarded", 1),
                        ("flushed", 7)])
SHAPER_COUNT = Layout([("flow", 9)])
EGRESS_COUNT = Layout([("flow", 9), ("transmitted", 1), ("bytes", 13), ("late_launch", 1)])

CMD_ENABLE, CMD_DISABLE = 1, 2

SOURCES = {
    "rx0": ("rx0_cnt_valid_i", "rx0_cnt_i", LEG_COUNT),
    "rx1": ("rx1_cnt_valid_i", "rx1_cnt_i", LEG_COUNT),
    "lookup": ("lookup_cnt_valid_i", "lookup_cnt_i", LEG_COUNT),
    "merge": ("merge_cnt_valid_i", "merge_cnt_i", MERGE_COUNT),
    "playout": ("playout_cnt_valid_i", "playout_cnt_i", PLAYOUT_COUNT),
    "shaper": ("shaper_cnt_valid_i", "shaper_cnt_i", SHAPER_COUNT),
    "egress": ("egress_cnt_valid_i", "egress_cnt_i", EGRESS_COUNT),
    "write_error": ("write_error_i", None, None),
    "read_error": ("read_error_i", None, None),
}


def counter_key(group, index, leg=0, flow=0):
    """Counter identity as CNT_SEL selects it, unused selectors dropped."""
    if group == GROUP_LEG:
        return (group, index, leg, 0)
    if group == GROUP_FLOW_LEG:
        return (group, index, leg, flow)
    if group == GROUP_FLOW:
        return (group, index, 0, flow)
    return (group, index, 0, 0)


def key_exists(key):
    return key[1] < COUNTERS_PER_GROUP[key[0]]


def event_counts(source, fields):
    """Counters incremented by one event, and by how much."""
    counts = []
    if source in ("rx0", "rx1", "lookup"):
        if fields["counter"] < NUM_LEG_COUNTERS:
            counts.append((counter_key(GROUP_LEG, fields["counter"], fields["leg"]), 1))
    elif source == "merge":
        for index, name in enumerate(FLOW_LEG_FIELDS):
            if fields.get(name, 0):
                key = counter_key(GROUP_FLOW_LEG, index, fields["leg"], fields["flow"])
                counts.append((key, fields[name]))
        if fields.get("resync", 0):
            counts.append((counter_key(GROUP_FLOW, FC_RESYNC, flow=fields["flow"]), 1))
        if fields.get("disabled", 0):
            counts.append((counter_key(GROUP_LEG, RXC_DISABLED, fields["leg"]), 1))
    elif source == "playout":
        for index, name in ((FC_TS_JUMP, "ts_jump"), (FC_SKIPPED, "skipped"),
                            (FC_DISCARDED, "discarded"), (FC_FLUSHED, "flushed")):
            if fields.get(name, 0):
                counts.append((counter_key(GROUP_FLOW, index, flow=fields["flow"]),
                               fields[name]))
    elif source == "shaper":
        counts.append((counter_key(GROUP_FLOW, FC_OVERDUE, flow=fields["flow"]), 1))
    elif source == "egress":
        flow = fields["flow"]
        if fields.get("transmitted", 0):
            counts.append((counter_key(GROUP_FLOW, FC_TX_PACKETS, flow=flow), 1))
            counts.append((counter_key(GROUP_FLOW, FC_TX_BYTES, flow=flow),
                           fields.get("bytes", 0)))
        if fields.get("late_launch", 0):
            counts.append((counter_key(GROUP_FLOW, FC_LATE_LAUNCH, flow=flow), 1))
    elif source == "write_error":
        counts.append((counter_key(GROUP_GLOBAL, GC_WRITE_ERROR), 1))
    elif source == "read_error":
        counts.append((counter_key(GROUP_GLOBAL, GC_READ_ERROR), 1))
    return [(key, amount) for key, amount in counts if amount]


def event_irqs(source, fields):
    bits = set()
    if source in ("rx0", "rx1") and fields["counter"] in (RXC_BUF_OVERFLOW, RXC_DESC_OVERFLOW):
        bits.add(IRQ_RX_OVERFLOW)
    if source == "write_error":
        bits.add(IRQ_WRITE_ERROR)
    if source == "read_error":
        bits.add(IRQ_READ_ERROR)
    if source == "egress" and fields.get("late_launch", 0):
        bits.add(IRQ_LATE_LAUNCH)
    if source == "shaper":
        bits.add(IRQ_OVERDUE)
    return bits


def params_from_registers(words):
    values = {name: 0 for name in FLOW_PARAMS.position}
    for register, bit, width, name, field_bit in FLOW_PARAM_LAYOUT:
        part = (words[register] >> bit) & ((1 << width) - 1)
        values[name] |= part << field_bit
    return FLOW_PARAMS.pack(**values)


def random_event(source, flows, legs=(0, 1)):
    flow = random.choice(flows)
    leg = random.choice(legs)
    if source in ("rx0", "rx1", "lookup"):
        return {"leg": leg, "counter": random.randrange(16)}
    if source == "merge":
        fields = {"flow": flow, "leg": leg}
        for name in FLOW_LEG_FIELDS:
            if name == "lost":
                fields[name] = random.choice([0, 0, 1, random.randrange(1 << 16)])
            else:
                fields[name] = random.randrange(2)
        fields["resync"] = int(random.random() < 0.2)
        fields["disabled"] = int(random.random() < 0.2)
        return fields
    if source == "playout":
        return {"flow": flow, "ts_jump": random.randrange(2),
                "skipped": random.choice([0, 1, random.randrange(1 << 16)]),
                "discarded": random.randrange(2), "flushed": random.randrange(128)}
    if source == "shaper":
        return {"flow": flow}
    if source == "egress":
        return {"flow": flow, "transmitted": random.randrange(2),
                "bytes": random.randrange(1 << 13), "late_launch": random.randrange(2)}
    return {}


# =============================================================================
# Bench
# =============================================================================

class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.axil = None
        self.cycle = 0
        self.queue = []
        self.traffic = None
        self.count = {}
        self.irq_expected = set()
        self.commands = []
        self.params = []
        self.cmd_ready_rate = 1.0
        self.cmd_ready = 1
        self.cnt_key = None
        self.cnt_lower = None
        self.cnt_upper = None
        self.cnt_take_cycle = None
        self.cnt_latencies = []
        self.lk_stage = []
        self.lk_table = {}
        self.lk_commit_latency = 12
        self.lk_read_latency = 4
        self.lk_commit_timer = 0
        self.lk_read_timer = 0
        self.lk_read_entry = 0
        self.lk_stages_seen = []
        self.lk_clears = 0
        self.lk_commits = 0

    # Start and reset -------------------------------------------------------

    def drive_idle(self):
        dut = self.dut
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_awaddr",
                     "s_axil_araddr", "s_axil_wdata", "s_axil_awprot", "s_axil_arprot"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        dut.units_init_done_i.value = 1
        dut.cmd_ready_i.value = 1
        dut.disable_done_valid_i.value = 0
        dut.disable_done_flow_i.value = 0
        dut.claimed_i.value = 0
        dut.holding_i.value = 0
        dut.stage_count_i.value = 0
        dut.commit_busy_i.value = 0
        dut.commit_done_i.value = 0
        dut.lk_read_done_i.value = 0
        dut.lk_read_entry_i.value = 0
        for valid, data, _ in SOURCES.values():
            getattr(dut, valid).value = 0
            if data:
                getattr(dut, data).value = 0

    async def start(self, master=True, wait_init=True, units_init=True):
        # Reset is asserted before the first rising edge, because the state
        # starts random and the assertions are enabled outside reset
        self.dut.rst_ni.set(Immediate(0))
        self.dut.clk_i.set(Immediate(0))
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        self.drive_idle()
        self.dut.units_init_done_i.value = int(units_init)
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 4)
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self.run_cycles())
        if master:
            self.attach_master()
        if wait_init:
            await self.wait_init()

    def attach_master(self):
        bus = AxiLiteBus.from_prefix(self.dut, "s_axil")
        self.axil = AxiLiteMaster(bus, self.dut.clk_i, self.dut.rst_ni,
                                  reset_active_level=False)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)

    async def wait_init(self):
        for _ in range(INIT_CYCLES):
            if int(self.dut.stats_init_done_o.value):
                break
            await RisingEdge(self.dut.clk_i)
        else:
            raise AssertionError(f"stats_init_done_o not set within {INIT_CYCLES} cycles of reset")
        await ClockCycles(self.dut.clk_i, 4)

    # Per-cycle model -------------------------------------------------------

    async def run_cycles(self):
        """Sample outputs and drive inputs in the middle of every cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1

            # Count valids fall with the reset, which their units share.
            # Held high up to the release edge, they fail
            # a_bank_no_event_in_init on a simulator whose disable iff sees
            # the release that the test writes at that edge.
            if not int(dut.rst_ni.value):
                self.drive_events({})
                continue
            if self.cmd_ready_rate >= 1.0:
                self.cmd_ready = 1
            else:
                self.cmd_ready = int(random.random() < self.cmd_ready_rate)
            dut.cmd_ready_i.value = self.cmd_ready
            self.sample_outputs()
            self.drive_lookup()
            events = self.queue.pop(0) if self.queue else {}
            if self.traffic:
                for source, rate in self.traffic["rates"].items():
                    if source not in events and random.random() < rate:
                        events[source] = random_event(source, self.traffic["flows"])
            self.drive_events(events)

    def sample_outputs(self):
        dut = self.dut
        if int(dut.cmd_valid_o.value) and self.cmd_ready:
            self.commands.append(FLOW_COMMAND.unpack(int(dut.cmd_o.value)))
        if int(dut.param_valid_o.value):
            self.params.append((int(dut.param_flow_o.value), int(dut.param_o.value)))
        if int(dut.cnt_req_valid_o.value) and int(dut.cnt_req_ready_o.value):
            self.cnt_take_cycle = self.cycle
            if self.cnt_key is not None:
                self.cnt_lower = self.count.get(self.cnt_key, 0)
        if int(dut.cnt_rsp_valid_o.value):
            self.cnt_latencies.append(self.cycle - self.cnt_take_cycle)
            if self.cnt_key is not None:
                self.cnt_upper = self.count.get(self.cnt_key, 0)

    def drive_lookup(self):
        """Stage, commit and read behaviour of the flow lookup."""
        dut = self.dut
        dut.commit_done_i.value = 0
        dut.lk_read_done_i.value = 0
        if self.lk_commit_timer:
            self.lk_commit_timer -= 1
            if self.lk_commit_timer == 0:
                for entry in self.lk_stage:
                    self.lk_table[(entry["way"], entry["index"])] = LK_ENTRY_T.pack(
                        valid=entry["valid"], key=entry["key"], flow=entry["flow"])
                self.lk_stage = []
                dut.commit_done_i.value = 1
        if self.lk_read_timer:
            self.lk_read_timer -= 1
            if self.lk_read_timer == 0:
                dut.lk_read_done_i.value = 1
                dut.lk_read_entry_i.value = self.lk_read_entry
        if int(dut.stage_valid_o.value):
            entry = LK_STAGE_T.unpack(int(dut.stage_o.value))
            self.lk_stages_seen.append(entry)
            self.lk_stage.append(entry)
        if int(dut.stage_clear_o.value):
            self.lk_clears += 1
            self.lk_stage = []
        if int(dut.commit_o.value):
            self.lk_commits += 1
            self.lk_commit_timer = self.lk_commit_latency
        if int(dut.lk_read_valid_o.value):
            way = int(dut.lk_read_way_o.value)
            index = int(dut.lk_read_index_o.value)
            self.lk_read_entry = self.lk_table.get((way, index), 0)
            self.lk_read_timer = self.lk_read_latency
        dut.stage_count_i.value = len(self.lk_stage)
        dut.commit_busy_i.value = int(self.lk_commit_timer > 0)

    def drive_events(self, events):
        dut = self.dut
        for source, (valid, data, layout) in SOURCES.items():
            fields = events.get(source)
            getattr(dut, valid).value = int(fields is not None)
            if fields is None:
                continue
            if layout:
                getattr(dut, data).value = layout.pack(**fields)
            for key, amount in event_counts(source, fields):
                self.count[key] = self.count.get(key, 0) + amount
            self.irq_expected |= event_irqs(source, fields)

    def post(self, **events):
        self.queue.append(dict(events))

    async def drain(self, extra=8):
        while self.queue:
            await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, extra)

    # Register access -------------------------------------------------------

    async def read(self, address):
        if self.axil is None:
            value, resp = await raw_read(self.dut, address)
            return value, AxiResp(resp)
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp

    async def write(self, address, value):
        if self.axil is None:
            return AxiResp(await raw_write(self.dut, address, value))
        response = await self.axil.write(address, value.to_bytes(4, "little"))
        return response.resp

    async def rd(self, address):
        value, resp = await self.read(address)
        assert resp == AxiResp.OKAY, f"read 0x{address:03x} answered {resp}"
        return value

    async def wr(self, address, value):
        resp = await self.write(address, value)
        assert resp == AxiResp.OKAY, f"write 0x{address:03x} answered {resp}"

    async def flow_command(self, flow, op):
        await self.wr(FLOW_SEL, flow)
        await self.wr(FLOW_CMD, op)
        return await self.rd(FLOW_STATUS)

    async def flow_status(self, flow):
        await self.wr(FLOW_SEL, flow)
        return await self.rd(FLOW_STATUS)

    async def wait_not_pending(self):
        for _ in range(200):
            if not (await self.rd(FLOW_STATUS)) & ST_PENDING:
                return
        raise AssertionError("flow command stays pending")

    async def counter(self, group, index, leg=0, flow=0, clear=False):
        """Read one counter and check it against the events driven so far."""
        key = counter_key(group, index, leg, flow)
        await self.wr(CNT_SEL, index | (leg << 8) | (flow << 16) | (group << 28))
        self.cnt_key = key if key_exists(key) else None
        self.cnt_lower = None
        self.cnt_upper = None
        await self.wr(CNT_CMD, CNT_READ_CLEAR if clear else CNT_READ)
        for _ in range(1000):
            if not (await self.rd(CNT_STATUS)) & 1:
                break
        else:
            raise AssertionError("counter read never completes")
        low = await self.rd(CNT_DATA_LO)
        high = await self.rd(CNT_DATA_HI)
        assert high < (1 << 16)
        value = (high << 32) | low
        if self.cnt_key is None:
            assert value == 0, f"unmapped counter {key} reads {value}"
        else:
            assert self.cnt_lower is not None and self.cnt_upper is not None
            assert self.cnt_lower <= value <= self.cnt_upper, (
                f"counter {key} read {value}, expected {self.cnt_lower}..{self.cnt_upper}")
            if clear:
                self.count[key] = self.count.get(key, 0) - value
        self.cnt_key = None
        return value


def bits(*numbers):
    value = 0
    for number in numbers:
        value |= 1 << number
    return value


# =============================================================================
# Register access
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_values(dut):
    """Every register reads its reset value and unmapped addresses fail."""
    bench = Bench(dut)
    await bench.start(wait_init=False, units_init=False)
    assert await bench.rd(STATUS) == 0
    await bench.wait_init()
    assert await bench.rd(STATUS) == 0
    dut.units_init_done_i.value = 1
    await ClockCycles(dut.clk_i, 3)

    for address, (reset, _) in RW_REGISTERS.items():
        assert await bench.rd(address) == reset, f"0x{address:03x}"
    for address, reset in RO_REGISTERS.items():
        assert await bench.rd(address) == reset, f"0x{address:03x}"
    for address in WO_REGISTERS:
        assert await bench.rd(address) == 0
    assert await bench.rd(STATUS) == 1

    for address in UNMAPPED:
        value, resp = await bench.read(address)
        assert resp == AxiResp.SLVERR and value == 0, f"0x{address:04x}"
        assert await bench.write(address, ALL_ONES) == AxiResp.SLVERR

    assert dut.irq_o.value == 0
    assert GLOBAL_CFG.unpack(int(dut.cfg_o.value)) == {
        "rx_enable": 0, "buf_base": 0, "port_rate": 0x147A_E148, "port_overhead": 24,
        "egress_latency": 0, "resync_k": 2, "stale_window": 10_000_000,
        "leg_holdoff": 1_000_000, "map_limit": 100_000_000}


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def register_access(dut):
    """Writable bits, byte strobes, read-only registers and the configuration."""
    bench = Bench(dut)
    await bench.start()

    for address, (_, mask) in RW_REGISTERS.items():
        await bench.wr(address, ALL_ONES)
        assert await bench.rd(address) == mask, f"0x{address:03x}"
        await bench.wr(address, 0)
        assert await bench.rd(address) == 0, f"0x{address:03x}"
        pattern = random.getrandbits(32)
        await bench.wr(address, pattern)
        assert await bench.rd(address) == pattern & mask, f"0x{address:03x}"

    for address, reset in RO_REGISTERS.items():
        if address in (IRQ_STATUS, LK_HASH01, LK_HASH23):
            continue
        assert await bench.write(address, ALL_ONES) == AxiResp.OKAY
        assert await bench.rd(address) == reset, f"0x{address:03x}"
    for address in WO_REGISTERS:
        await bench.wr(address, 0)
        assert await bench.rd(address) == 0

    # Byte strobes
    await bench.wr(STALE_WINDOW, 0x1122_3344)
    await bench.axil.write(STALE_WINDOW + 2, b"\xAB")
    assert await bench.rd(STALE_WINDOW) == 0x11AB_3344
    await bench.wr(MAP_LIMIT, 100_000_000)
    await bench.axil.write(MAP_LIMIT, b"\x01\x02")
    await bench.axil.write(MAP_LIMIT + 3, b"\x04")
    assert await bench.rd(MAP_LIMIT) == 0x0400_0201 | (100_000_000 & 0x00FF_0000)

    # Configuration follows the registers
    values = {
        "rx_enable": 1, "buf_base": random.getrandbits(37) << 11,
        "port_rate": random.getrandbits(46), "port_overhead": random.getrandbits(8),
        "egress_latency": random.getrandbits(16), "resync_k": random.getrandbits(4),
        "stale_window": random.getrandbits(32), "leg_holdoff": random.getrandbits(32),
        "map_limit": random.getrandbits(32)}
    await bench.wr(CTRL, 1)
    await bench.wr(BUF_BASE_LO, values["buf_base"] & ALL_ONES)
    await bench.wr(BUF_BASE_HI, values["buf_base"] >> 32)
    await bench.wr(PORT_RATE_LO, values["port_rate"] & ALL_ONES)
    await bench.wr(PORT_RATE_HI, values["port_rate"] >> 32)
    await bench.wr(PORT_OVERHEAD, values["port_overhead"])
    await bench.wr(EGRESS_LATENCY, values["egress_latency"])
    await bench.wr(RESYNC_K, values["resync_k"])
    await bench.wr(STALE_WINDOW, values["stale_window"])
    await bench.wr(LEG_HOLDOFF, values["leg_holdoff"])
    await bench.wr(MAP_LIMIT, values["map_limit"])
    assert GLOBAL_CFG.unpack(int(dut.cfg_o.value)) == values


# =============================================================================
# Interrupts
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def interrupt(dut):
    """Event sources set IRQ_STATUS, writes of one clear it, the mask gates irq_o."""
    bench = Bench(dut)
    await bench.start()

    sources = [
        ("write_error", {}, IRQ_WRITE_ERROR),
        ("read_error", {}, IRQ_READ_ERROR),
        ("rx0", {"leg": 0, "counter": RXC_BUF_OVERFLOW}, IRQ_RX_OVERFLOW),
        ("rx1", {"leg": 1, "counter": RXC_DESC_OVERFLOW}, IRQ_RX_OVERFLOW),
        ("egress", {"flow": 3, "transmitted": 1, "bytes": 100, "late_launch": 1},
         IRQ_LATE_LAUNCH),
        ("shaper", {"flow": 9}, IRQ_OVERDUE),
    ]
    for source, fields, bit in sources:
        await bench.wr(IRQ_STATUS, 0xFF)
        assert await bench.rd(IRQ_STATUS) == 0
        bench.post(**{source: fields})
        await bench.drain()
        assert await bench.rd(IRQ_STATUS) == bits(bit), source
        assert dut.irq_o.value == 0

        await bench.wr(IRQ_MASK, 0xFF ^ bits(bit))
        await ClockCycles(dut.clk_i, 3)
        assert dut.irq_o.value == 0
        await bench.wr(IRQ_MASK, bits(bit))
        await ClockCycles(dut.clk_i, 3)
        assert dut.irq_o.value == 1
        await bench.wr(IRQ_STATUS, 0xFF ^ bits(bit))
        assert await bench.rd(IRQ_STATUS) == bits(bit)
        await bench.wr(IRQ_STATUS, bits(bit))
        assert await bench.rd(IRQ_STATUS) == 0
        await ClockCycles(dut.clk_i, 3)
        assert dut.irq_o.value == 0
        await bench.wr(IRQ_MASK, 0)

    # Other parser counts raise nothing
    await bench.wr(IRQ_STATUS, 0xFF)
    for counter in range(16):
        if counter not in (RXC_BUF_OVERFLOW, RXC_DESC_OVERFLOW):
            bench.post(rx0={"leg": 0, "counter": counter}, rx1={"leg": 1, "counter": counter},
                       lookup={"leg": 0, "counter": RXC_BUF_OVERFLOW})
    bench.post(egress={"flow": 1, "transmitted": 1, "bytes": 64, "late_launch": 0})
    await bench.drain()
    assert await bench.rd(IRQ_STATUS) == 0

    # A refused command and a commit raise their own bits
    await bench.wr(FLOW_SEL, 4)
    await bench.wr(FLOW_CMD, OP_DISABLE)
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED)
    await bench.wr(LK_CMD, LK_COMMIT)
    for _ in range(50):
        if not (await bench.rd(LK_STATUS)) & LK_BUSY:
            break
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED, IRQ_COMMIT_DONE)

    # Byte strobes apply to clears too
    await bench.axil.write(IRQ_STATUS + 1, b"\xFF")
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED, IRQ_COMMIT_DONE)
    await bench.wr(IRQ_MASK, 0xFF)
    await ClockCycles(dut.clk_i, 3)
    assert dut.irq_o.value == 1
    await bench.wr(IRQ_STATUS, 0xFF)
    await ClockCycles(dut.clk_i, 3)
    assert dut.irq_o.value == 0

    # Clears race events, which win in the cycle they meet
    bench.traffic = {"flows": [1], "rates": {"write_error": 0.5, "shaper": 0.5}}
    for _ in range(40):
        await bench.wr(IRQ_STATUS, bits(IRQ_WRITE_ERROR, IRQ_OVERDUE))
    bench.traffic = None
    await ClockCycles(dut.clk_i, 4)
    assert await bench.rd(IRQ_STATUS) & ~bits(IRQ_WRITE_ERROR, IRQ_OVERDUE) == 0
    await bench.wr(IRQ_STATUS, 0xFF)
    assert await bench.rd(IRQ_STATUS) == 0


# =============================================================================
# Flow commands
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def flow_refusals(dut):
    """Command handshake, enabled and busy state, refusals and FLOW_DRAINED."""
    bench = Bench(dut)
    await bench.start(units_init=False)

    # Before INIT_DONE every command is refused
    for op in (OP_WRITE, OP_READ, OP_ENABLE, OP_DISABLE):
        assert await bench.flow_command(5, op) == ST_REFUSED
    await bench.wr(LK_CMD, LK_STAGE)
    assert await bench.rd(LK_STATUS) == 0
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED)
    assert not bench.commands and not bench.params and not bench.lk_stages_seen
    dut.units_init_done_i.value = 1
    await ClockCycles(dut.clk_i, 3)
    assert await bench.rd(STATUS) == 1
    await bench.wr(IRQ_STATUS, 0xFF)

    # ENABLE waits for the lookup
    bench.cmd_ready_rate = 0.0
    await ClockCycles(dut.clk_i, 2)
    status = await bench.flow_command(5, OP_ENABLE)
    assert status == ST_ENABLED | ST_PENDING
    assert dut.cmd_valid_o.value == 1
    assert FLOW_COMMAND.unpack(int(dut.cmd_o.value)) == {"cmd": CMD_ENABLE, "flow": 5}
    for op in (OP_DISABLE, OP_READ, OP_WRITE):
        status = await bench.flow_command(5, op)
        assert status == ST_ENABLED | ST_PENDING | ST_REFUSED
    status = await bench.flow_command(6, OP_ENABLE)
    assert status == ST_PENDING | ST_REFUSED
    await ClockCycles(dut.clk_i, 20)
    assert not bench.commands
    bench.cmd_ready_rate = 0.3
    await bench.wr(FLOW_SEL, 5)
    await bench.wait_not_pending()
    assert bench.commands == [{"cmd": CMD_ENABLE, "flow": 5}]
    assert await bench.rd(FLOW_STATUS) == ST_ENABLED | ST_REFUSED

    # An enabled flow refuses ENABLE and WRITE, accepts READ
    assert await bench.flow_command(5, OP_ENABLE) == ST_ENABLED | ST_REFUSED
    assert await bench.flow_command(5, OP_WRITE) == ST_ENABLED | ST_REFUSED
    assert await bench.flow_command(5, OP_READ) == ST_ENABLED
    assert not bench.params

    # Unknown codes are refused
    for op in (0, 5, 6, 7):
        assert await bench.flow_command(5, op) == ST_ENABLED | ST_REFUSED
    assert await bench.flow_status(6) == ST_REFUSED

    # DISABLE makes the flow busy until the shaper is done and it drains
    await bench.wr(IRQ_STATUS, 0xFF)
    status = await bench.flow_command(5, OP_DISABLE)
    assert status & ~ST_PENDING == ST_BUSY
    await bench.wait_not_pending()
    assert bench.commands[-1] == {"cmd": CMD_DISABLE, "flow": 5}
    for op in (OP_ENABLE, OP_WRITE, OP_DISABLE):
        assert await bench.flow_command(5, op) == ST_BUSY | ST_REFUSED
    assert await bench.flow_command(5, OP_READ) == ST_BUSY
    await bench.wr(IRQ_STATUS, 0xFF)

    dut.claimed_i.value = 1 << 5
    await ClockCycles(dut.clk_i, 2)
    dut.disable_done_flow_i.value = 5
    dut.disable_done_valid_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.disable_done_valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.flow_status(5) == ST_BUSY
    dut.holding_i.value = 1 << 5
    await ClockCycles(dut.clk_i, 2)
    dut.claimed_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.flow_status(5) == ST_BUSY
    assert await bench.rd(IRQ_STATUS) == 0
    dut.holding_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.flow_status(5) == 0
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_FLOW_DRAINED)

    # Claimed slots of an enabled flow come and go without FLOW_DRAINED
    await bench.wr(IRQ_STATUS, 0xFF)
    assert await bench.flow_command(5, OP_ENABLE) & ~ST_PENDING == ST_ENABLED
    await bench.wait_not_pending()
    dut.claimed_i.value = 1 << 5
    await ClockCycles(dut.clk_i, 3)
    assert await bench.rd(FLOW_STATUS) == ST_ENABLED | ST_BUSY
    dut.claimed_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.rd(FLOW_STATUS) == ST_ENABLED
    assert await bench.rd(IRQ_STATUS) == 0

    # Busy from claimed slots alone still refuses ENABLE of a disabled flow
    dut.claimed_i.value = 1 << 200
    await ClockCycles(dut.clk_i, 2)
    assert await bench.flow_command(200, OP_ENABLE) == ST_BUSY | ST_REFUSED
    dut.claimed_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED, IRQ_FLOW_DRAINED)
    assert await bench.flow_command(200, OP_ENABLE) & ~ST_PENDING == ST_ENABLED
    await bench.wait_not_pending()
    assert bench.commands[-1] == {"cmd": CMD_ENABLE, "flow": 200}

    # The status belongs to the selected flow
    assert await bench.flow_status(5) == ST_ENABLED
    assert await bench.flow_status(4) == 0
    assert await bench.flow_status(200) == ST_ENABLED
    assert len(bench.commands) == 4


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def flow_parameters(dut):
    """WRITE broadcasts the staging registers, READ returns them from the shadow."""
    bench = Bench(dut)
    await bench.start()

    # A flow never written reads as zero
    for number in range(18):
        await bench.wr(FLOW_PARAM0 + 4 * number, ALL_ONES)
    assert await bench.flow_command(300, OP_READ) & ~ST_PENDING == 0
    for number in range(18):
        assert await bench.rd(FLOW_PARAM0 + 4 * number) == 0

    written = {}
    for flow in (0, 7, 255, 256, 511):
        words = [random.getrandbits(32) & mask for mask in FLOW_PARAM_MASKS]
        for number, word in enumerate(words):
            await bench.wr(FLOW_PARAM0 + 4 * number, word)
        before = len(bench.params)
        assert await bench.flow_command(flow, OP_WRITE) == 0
        await ClockCycles(dut.clk_i, 2)
        assert len(bench.params) == before + 1
        assert bench.params[-1] == (flow, params_from_registers(words))
        written[flow] = words

    for number in range(18):
        await bench.wr(FLOW_PARAM0 + 4 * number, 0)
    for flow, words in written.items():
        assert await bench.flow_command(flow, OP_READ) & ~ST_PENDING == 0
        for number, word in enumerate(words):
            assert await bench.rd(FLOW_PARAM0 + 4 * number) == word, (flow, number)

    # A byte lane of FLOW_PARAM9 and the broadcast of the merged word
    await bench.axil.write(FLOW_PARAM0 + 4 * 9 + 2, b"\x5F")
    expected = (written[511][9] & 0xFF00_FFFF) | (0x5F << 16)
    expected &= FLOW_PARAM_MASKS[9]
    assert await bench.rd(FLOW_PARAM0 + 4 * 9) == expected
    words = list(written[511])
    words[9] = expected
    await bench.flow_command(12, OP_WRITE)
    await ClockCycles(dut.clk_i, 2)
    assert bench.params[-1] == (12, params_from_registers(words))

    # Refused WRITE and READ leave the shadow and staging alone
    await bench.flow_command(12, OP_ENABLE)
    await bench.wait_not_pending()
    count = len(bench.params)
    await bench.wr(FLOW_PARAM0, 0x123)
    assert await bench.flow_command(12, OP_WRITE) & ST_REFUSED
    assert len(bench.params) == count
    assert await bench.flow_command(12, OP_READ) & ~ST_PENDING == ST_ENABLED
    assert await bench.rd(FLOW_PARAM0) == words[0]


# =============================================================================
# Lookup staging
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def lookup_staging(dut):
    """STAGE, CLEAR, COMMIT, READ, refusals and the live hash."""
    bench = Bench(dut)
    await bench.start()

    def entry_word(index, way, valid, flow):
        return index | (way << 12) | (valid << 16) | (flow << 20)

    staged = []
    indices = random.sample(range(1024), 8)
    for number in range(8):
        ip = random.getrandbits(32)
        port = random.getrandbits(16)
        leg = random.getrandbits(1)
        index, way, flow = indices[number], random.getrandbits(2), random.getrandbits(9)
        await bench.wr(LK_KEY_IP, ip)
        await bench.wr(LK_KEY_PORT, port | (leg << 16))
        await bench.wr(LK_ENTRY, entry_word(index, way, 1, flow))
        await bench.wr(LK_CMD, LK_STAGE)
        await ClockCycles(dut.clk_i, 2)
        staged.append({"way": way, "index": index, "valid": 1,
                       "key": (leg << 48) | (ip << 16) | port, "flow": flow})
        status = await bench.rd(LK_STATUS)
        assert status == (number + 1) | (LK_FULL if number == 7 else 0)
    assert bench.lk_stages_seen == staged
    assert not (await bench.rd(FLOW_STATUS)) & ST_REFUSED

    await bench.wr(LK_CMD, LK_STAGE)
    assert await bench.rd(FLOW_STATUS) & ST_REFUSED
    assert len(bench.lk_stages_seen) == 8
    await bench.wr(LK_CMD, LK_CLEAR)
    await ClockCycles(dut.clk_i, 2)
    assert await bench.rd(LK_STATUS) == 0
    assert bench.lk_clears == 1
    assert not (await bench.rd(FLOW_STATUS)) & ST_REFUSED

    # Commit two entries, refusals while it runs
    await bench.wr(IRQ_STATUS, 0xFF)
    bench.lk_commit_latency = 60
    chosen = staged[:2]
    for entry in chosen:
        await bench.wr(LK_KEY_IP, (entry["key"] >> 16) & ALL_ONES)
        await bench.wr(LK_KEY_PORT, (entry["key"] & 0xFFFF) | ((entry["key"] >> 48) << 16))
        await bench.wr(LK_ENTRY, entry_word(entry["index"], entry["way"], 1, entry["flow"]))
        await bench.wr(LK_CMD, LK_STAGE)
    await bench.wr(LK_CMD, LK_COMMIT)
    assert await bench.rd(LK_STATUS) & LK_BUSY
    for op in (LK_STAGE, LK_COMMIT, LK_READ, LK_CLEAR):
        await bench.wr(LK_CMD, op)
        assert await bench.rd(FLOW_STATUS) & ST_REFUSED
    assert bench.lk_commits == 1
    for _ in range(100):
        if not (await bench.rd(LK_STATUS)) & LK_BUSY:
            break
    assert await bench.rd(LK_STATUS) == 0
    assert await bench.rd(IRQ_STATUS) == bits(IRQ_CFG_REFUSED, IRQ_COMMIT_DONE)

    # Read back a committed and an empty entry
    for entry in chosen:
        await bench.wr(LK_ENTRY, entry_word(entry["index"], entry["way"], 0, 0))
        await bench.wr(LK_CMD, LK_READ)
        for _ in range(50):
            if not (await bench.rd(LK_STATUS)) & LK_BUSY:
                break
        assert await bench.rd(LK_RD_KEY_IP) == (entry["key"] >> 16) & ALL_ONES
        assert await bench.rd(LK_RD_KEY_PORT) == ((entry["key"] & 0xFFFF)
                                                   | ((entry["key"] >> 48) << 16))
        assert await bench.rd(LK_RD_ENTRY) == (1 << 16) | (entry["flow"] << 20)
    free_index = next(i for i in range(1024) if (0, i) not in bench.lk_table)
    await bench.wr(LK_ENTRY, entry_word(free_index, 0, 1, 3))
    await bench.wr(LK_CMD, LK_READ)
    await ClockCycles(dut.clk_i, 10)
    for address in (LK_RD_KEY_IP, LK_RD_KEY_PORT, LK_RD_ENTRY):
        assert await bench.rd(address) == 0

    # The hash of a key is an XOR of one row per set key bit, so it is
    # linear and the zero key hashes to zero in every way.
    async def hashes(key):
        await bench.wr(LK_KEY_IP, (key >> 16) & ALL_ONES)
        await bench.wr(LK_KEY_PORT, (key & 0xFFFF) | ((key >> 48) << 16))
        await ClockCycles(dut.clk_i, 2)
        low = await bench.rd(LK_HASH01)
        high = await bench.rd(LK_HASH23)
        for word in (low, high):
            assert word & 0xFC00_FC00 == 0
        return [low & 0x3FF, low >> 16, high & 0x3FF, high >> 16]

    def h3(key):
        indexes = []
        for rows in H3_ROWS:
            index = 0
            for key_bit, row in enumerate(rows):
                if (key >> key_bit) & 1:
                    index ^= row
            indexes.append(index)
        return indexes

    assert await hashes(0) == [0, 0, 0, 0]
    for key_bit in range(49):
        assert await hashes(1 << key_bit) == h3(1 << key_bit), key_bit
    for _ in range(6):
        first = random.getrandbits(49)
        second = random.getrandbits(49)
        one = await hashes(first)
        two = await hashes(second)
        assert one == h3(first) and two == h3(second)
        assert await hashes(first ^ second) == [a ^ b for a, b in zip(one, two)]


# =============================================================================
# Counters
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def counters_directed(dut):
    """Each counter of each group counts its own events, clear on read."""
    bench = Bench(dut)
    await bench.start()

    # Per leg, with several sources on one counter in one cycle
    for counter in range(16):
        bench.post(rx0={"leg": 0, "counter": counter}, rx1={"leg": 1, "counter": counter},
                   lookup={"leg": counter % 2, "counter": counter},
                   merge={"flow": 1, "leg": counter % 2, "disabled": 1})
        bench.post(rx1={"leg": 0, "counter": counter})
    await bench.drain()
    for leg in (0, 1):
        for counter in range(16):
            expected = bench.count.get(counter_key(GROUP_LEG, counter, leg), 0)
            assert await bench.counter(GROUP_LEG, counter, leg) == expected

    # Per flow and leg
    for _ in range(40):
        bench.post(merge=random_event("merge", [0, 3, 511]))
    await bench.drain()
    for flow in (0, 3, 511, 4):
        for leg in (0, 1):
            for index in range(16):
                await bench.counter(GROUP_FLOW_LEG, index, leg, flow)

    # Per flow, all sources in the same cycles
    for _ in range(40):
        bench.post(**{source: random_event(source, [2, 9, 400])
                      for source in ("merge", "playout", "shaper", "egress")})
    await bench.drain()
    for flow in (2, 9, 400, 401):
        for index in range(16):
            await bench.counter(GROUP_FLOW, index, flow=flow)

    # Global
    for number in range(7):
        if number % 2:
            bench.post(write_error={}, read_error={})
        else:
            bench.post(write_error={})
    await bench.drain()
    assert await bench.counter(GROUP_GLOBAL, GC_WRITE_ERROR) == 7
    assert await bench.counter(GROUP_GLOBAL, GC_READ_ERROR) == 3
    assert await bench.counter(GROUP_GLOBAL, 2) == 0

    # Read and clear
    assert await bench.counter(GROUP_GLOBAL, GC_WRITE_ERROR, clear=True) == 7
    assert await bench.counter(GROUP_GLOBAL, GC_WRITE_ERROR) == 0
    for group, index, leg, flow in ((GROUP_LEG, 0, 1, 0), (GROUP_FLOW_LEG, 0, 0, 3),
                                    (GROUP_FLOW, FC_TX_BYTES, 0, 9),
                                    (GROUP_FLOW, FC_RESYNC, 0, 2)):
        expected = bench.count.get(counter_key(group, index, leg, flow), 0)
        assert await bench.counter(group, index, leg, flow, clear=True) == expected
        assert await bench.counter(group, index, leg, flow) == 0

    # Counters are 48 bits wide
    for _ in range(65_600):
        bench.post(merge={"flow": 77, "leg": 1, "lost": 0xFFFF})
    await bench.drain()
    assert await bench.counter(GROUP_FLOW_LEG, 7, 1, 77) == 65_600 * 0xFFFF

    bench.dut._log.info("counter request to response: %s cycles",
                        sorted(set(bench.cnt_latencies)))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def counters_racing(dut):
    """Reads and clears race increments on a few hot rows and lose nothing."""
    bench = Bench(dut)
    await bench.start()

    hot_flows = [6, 7]
    bench.traffic = {"flows": hot_flows, "rates": {
        "rx0": 0.7, "rx1": 0.7, "lookup": 0.5, "merge": 0.8, "playout": 0.8,
        "shaper": 0.5, "egress": 0.8, "write_error": 0.3, "read_error": 0.3}}
    keys = [counter_key(GROUP_LEG, index, leg) for index in (0, 9, 12, 13) for leg in (0, 1)]
    keys += [counter_key(GROUP_FLOW_LEG, index, leg, flow)
             for index in (0, 2, 7) for leg in (0, 1) for flow in hot_flows]
    keys += [counter_key(GROUP_FLOW, index, 0, flow)
             for index in range(9) for flow in hot_flows]
    keys += [counter_key(GROUP_GLOBAL, index) for index in (0, 1)]

    cleared = 0
    for number in range(120):
        if number == 60:
            # Every source on one row in every cycle
            bench.traffic = {"flows": [6], "rates": {
                source: 1.0 for source in ("merge", "playout", "shaper", "egress")}}
        group, index, leg, flow = random.choice(keys)
        clear = random.random() < 0.5
        cleared += clear
        await bench.counter(group, index, leg, flow, clear=clear)

    # Events alternating between two rows of one bank in every cycle keep an
    # event deferred, so a second read waits for the first gap in them
    bench.traffic = None
    await ClockCycles(dut.clk_i, 10)
    bench.queue.extend({"merge": {"flow": 6, "leg": cycle % 2, "received": 1}}
                       for cycle in range(600))
    await bench.counter(GROUP_FLOW_LEG, 0, 0, 7)
    await bench.counter(GROUP_FLOW_LEG, 0, 1, 6, clear=True)
    assert bench.cnt_latencies[-1] > 100
    await bench.drain()

    for group, index, leg, flow in keys:
        expected = bench.count.get((group, index, leg, flow), 0)
        assert await bench.counter(group, index, leg, flow) == expected
    assert cleared > 20
    bench.dut._log.info("counter request to response under traffic: %s cycles",
                        sorted(set(bench.cnt_latencies)))


# =============================================================================
# Bus ordering and reset
# =============================================================================

async def raw_write(dut, address, data, strobe=0xF, order="together", gap=3):
    """Write with the address and data channels in the order given."""
    async def send_address():
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.s_axil_awready.value):
                break
        await RisingEdge(dut.clk_i)
        dut.s_axil_awvalid.value = 0

    async def send_data():
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_wvalid.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.s_axil_wready.value):
                break
        await RisingEdge(dut.clk_i)
        dut.s_axil_wvalid.value = 0

    if order == "together":
        first = cocotb.start_soon(send_address())
        await send_data()
        await first
    elif order == "address":
        await send_address()
        await ClockCycles(dut.clk_i, gap)
        await send_data()
    else:
        await send_data()
        await ClockCycles(dut.clk_i, gap)
        await send_address()
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            resp = int(dut.s_axil_bresp.value)
            await RisingEdge(dut.clk_i)
            return resp


async def raw_read(dut, address):
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_arready.value):
            break
    await RisingEdge(dut.clk_i)
    dut.s_axil_arvalid.value = 0
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            value = int(dut.s_axil_rdata.value)
            resp = int(dut.s_axil_rresp.value)
            await RisingEdge(dut.clk_i)
            return value, resp


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def bus_ordering(dut):
    """Channels in any order, one write and one read outstanding, stalled responses."""
    bench = Bench(dut)
    await bench.start(master=False)
    await RisingEdge(dut.clk_i)

    for order, address, value in (("together", EGRESS_LATENCY, 0x1111),
                                  ("address", LEG_HOLDOFF, 0x2222_3333),
                                  ("data", MAP_LIMIT, 0x4444_5555)):
        assert await raw_write(dut, address, value, order=order, gap=5) == 0
        assert await raw_read(dut, address) == (value, 0)
    assert await raw_write(dut, 0x038, 1, order="data") == 2
    assert await raw_read(dut, 0x038) == (0, 2)

    # The low address bits select no byte
    assert await raw_read(dut, PORT_OVERHEAD + 2) == (24, 0)
    assert await raw_write(dut, PORT_OVERHEAD + 3, 25) == 0
    assert await raw_read(dut, PORT_OVERHEAD + 1) == (25, 0)

    # A stalled write response holds off the next address and data
    dut.s_axil_bready.value = 0
    task = cocotb.start_soon(raw_write(dut, RESYNC_K, 7))
    await ClockCycles(dut.clk_i, 6)
    assert dut.s_axil_bvalid.value == 1
    assert dut.s_axil_awready.value == 0 and dut.s_axil_wready.value == 0
    await ClockCycles(dut.clk_i, 6)
    dut.s_axil_bready.value = 1
    assert await task == 0

    # A stalled read response holds off the next address
    dut.s_axil_rready.value = 0
    task = cocotb.start_soon(raw_read(dut, RESYNC_K))
    await ClockCycles(dut.clk_i, 6)
    assert dut.s_axil_rvalid.value == 1 and dut.s_axil_arready.value == 0
    assert int(dut.s_axil_rdata.value) == 7
    dut.s_axil_rready.value = 1
    assert await task == (7, 0)

    # Write and read at once on both directions
    write = cocotb.start_soon(raw_write(dut, PORT_OVERHEAD, 99))
    value = await raw_read(dut, EGRESS_LATENCY)
    assert value == (0x1111, 0)
    assert await write == 0
    assert await raw_read(dut, PORT_OVERHEAD) == (99, 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def first_cycle_after_reset(dut):
    """Nothing is taken in reset and a request in the first cycle after it is served."""
    bench = Bench(dut)
    dut.rst_ni.set(Immediate(0))
    dut.clk_i.set(Immediate(0))
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
    bench.drive_idle()
    dut.s_axil_araddr.value = PORT_OVERHEAD
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = IRQ_MASK
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x5A
    dut.s_axil_wvalid.value = 1
    for _ in range(6):
        await FallingEdge(dut.clk_i)
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid", "cmd_valid_o", "param_valid_o", "stage_valid_o",
                     "commit_o", "lk_read_valid_o", "cnt_req_valid_o", "irq_o"):
            assert getattr(dut, name).value == 0, name

    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    assert dut.s_axil_arready.value == 1
    assert dut.s_axil_awready.value == 1 and dut.s_axil_wready.value == 1
    await RisingEdge(dut.clk_i)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    got_read = got_write = False
    for _ in range(10):
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rdata.value) == 24 and int(dut.s_axil_rresp.value) == 0
            got_read = True
        if int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            got_write = True
    assert got_read and got_write
    assert await raw_read(dut, IRQ_MASK) == (0x5A, 0)
    assert await raw_read(dut, STATUS) == (0, 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_in_traffic(dut):
    """A reset during a write and counter traffic restores every reset value."""
    bench = Bench(dut)
    await bench.start(master=False)
    await bench.wr(IRQ_MASK, 0xFF)
    await bench.wr(PORT_OVERHEAD, 3)
    await bench.flow_command(9, OP_ENABLE)
    await bench.wait_not_pending()
    bench.cmd_ready_rate = 0.0
    await bench.flow_command(9, OP_DISABLE)
    bench.traffic = {"flows": [1, 2], "rates": {source: 0.9 for source in SOURCES}}
    await ClockCycles(dut.clk_i, 50)
    assert dut.irq_o.value == 1
    assert dut.cmd_valid_o.value == 1

    # Address taken, data still missing when reset hits
    dut.s_axil_awaddr.value = CTRL
    dut.s_axil_awvalid.value = 1
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_awready.value):
            break
    await RisingEdge(dut.clk_i)
    dut.s_axil_awvalid.value = 0
    bench.traffic = None
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                 "s_axil_rvalid", "cmd_valid_o", "param_valid_o", "stage_valid_o",
                 "commit_o", "lk_read_valid_o", "cnt_req_valid_o", "cnt_req_ready_o",
                 "cnt_rsp_valid_o", "stats_init_done_o", "irq_o"):
        assert getattr(dut, name).value == 0, name
    await ClockCycles(dut.clk_i, 3)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.drive_idle()
    bench.queue = []
    bench.count = {}
    bench.cmd_ready_rate = 1.0
    commands = len(bench.commands)

    # The data alone must not complete the abandoned write
    dut.s_axil_wdata.value = 1
    dut.s_axil_wvalid.value = 1
    await FallingEdge(dut.clk_i)
    assert dut.s_axil_wready.value == 1
    await RisingEdge(dut.clk_i)
    dut.s_axil_wvalid.value = 0
    await ClockCycles(dut.clk_i, 4)
    assert dut.s_axil_bvalid.value == 0
    dut.s_axil_awaddr.value = STALE_WINDOW
    dut.s_axil_awvalid.value = 1
    await FallingEdge(dut.clk_i)
    assert dut.s_axil_awready.value == 1
    await RisingEdge(dut.clk_i)
    dut.s_axil_awvalid.value = 0
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            break
    await RisingEdge(dut.clk_i)
    assert await bench.rd(STALE_WINDOW) == 1
    await bench.wr(STALE_WINDOW, 10_000_000)

    await bench.wait_init()
    for address, (reset, _) in RW_REGISTERS.items():
        assert await bench.rd(address) == reset, f"0x{address:03x}"
    for address, reset in RO_REGISTERS.items():
        assert await bench.rd(address) == reset, f"0x{address:03x}"
    assert await bench.flow_status(9) == 0
    assert len(bench.commands) == commands
    for group, index, leg, flow in ((GROUP_LEG, 0, 0, 0), (GROUP_FLOW_LEG, 0, 1, 1),
                                    (GROUP_FLOW, FC_TX_PACKETS, 0, 2),
                                    (GROUP_GLOBAL, GC_READ_ERROR, 0, 0)):
        assert await bench.counter(group, index, leg, flow) == 0
