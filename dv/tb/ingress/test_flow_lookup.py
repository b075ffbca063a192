# =============================================================================
# test_flow_lookup.py : flow lookup unit tests
# =============================================================================

from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from ingress_tb import (WATCHDOG_NS, FLOW_CMD, FLOW_CMD_DISABLE, FLOW_CMD_ENABLE, LEG_COUNT, LK_COMMAND,
                        LK_ENTRY, LK_EVENT, LK_PACKET, LK_STAGE, RX_DESC, RXC, h3_index,
                        lookup_key, next_cycle, reset, sample_point, seeded, start_clock,
                        value_of)

WAYS = 4
DEPTH = 1024
STAGE_DEPTH = 8


# -----------------------------------------------------------------------------
# Flow table and cuckoo placement
# -----------------------------------------------------------------------------

class Table:
    def __init__(self):
        self.ways = [[None] * DEPTH for _ in range(WAYS)]

    def copy(self):
        other = Table()
        other.ways = [list(way) for way in self.ways]
        return other

    def lookup(self, key):
        for way in range(WAYS):
            entry = self.ways[way][h3_index(way, key)]
            if entry is not None and entry[0] == key:
                return entry[1]
        return None

    def apply(self, writes):
        for way, index, valid, key, flow in writes:
            self.ways[way][index] = (key, flow) if valid else None

    def locate(self, key):
        for way in range(WAYS):
            index = h3_index(way, key)
            entry = self.ways[way][index]
            if entry is not None and entry[0] == key:
                return way, index
        return None

    def plan_insert(self, key, flow, max_moves=STAGE_DEPTH - 1):
        """Writes that place key, moving at most max_moves keys along a free path."""
        starts = [(way, h3_index(way, key)) for way in range(WAYS)]
        for way, index in starts:
            if self.ways[way][index] is None:
                return [(way, index, 1, key, flow)]
        parent = {position: None for position in starts}
        frontier = deque((position, 0) for position in starts)
        while frontier:
            (way, index), depth = frontier.popleft()
            if depth >= max_moves:
                continue
            occupant = self.ways[way][index]
            for other in range(WAYS):
                position = (other, h3_index(other, occupant[0]))
                if other == way or position in parent:
                    continue
                parent[position] = (way, index)
                if self.ways[other][position[1]] is None:
                    writes = []
                    while parent[position] is not None:
                        source = parent[position]
                        moved_key, moved_flow = self.ways[source[0]][source[1]]
                        writes.append((position[0], position[1], 1, moved_key, moved_flow))
                        position = source
                    writes.append((position[0], position[1], 1, key, flow))
                    return writes
                frontier.append((position, depth + 1))
        return None


def random_keys(rng, count):
    keys = set()
    while len(keys) < count:
        keys.add(lookup_key(rng.getrandbits(1), 0xEF000000 | rng.getrandbits(20),
                            rng.getrandbits(16)))
    return sorted(keys)


def key_desc(key, seq=0):
    return {"leg": key >> 48 & 1, "dst_ip": key >> 16 & 0xFFFFFFFF, "dst_port": key & 0xFFFF,
            "seq": seq & 0xFFFF, "timestamp": seq * 90 & 0xFFFFFFFF, "ssrc": 0x5EED,
            "length": 40 + seq % 2000, "buf_ptr": seq & 0x1FF, "arrival": 123456 + seq}


def desc_key(desc):
    return lookup_key(desc["leg"], desc["dst_ip"], desc["dst_port"])


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------

class LookupTb:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sources = [deque(), deque()]
        self.cmds = deque()
        self.ops = deque()
        self.ready_rng = None
        self.event_ready = 1
        self.accepted = []
        self.events = []
        self.misses = []
        self.commit_events = []
        self.read_results = []
        self.busy_cycles = []
        self.init_cycle = None
        self.read_cycle = None
        self.in_reset = False
        self.release_cycle = 0
        start_clock(dut)
        for name in ("desc0_valid_i", "desc0_i", "desc1_valid_i", "desc1_i", "cmd_valid_i",
                     "cmd_i", "stage_valid_i", "stage_i", "stage_clear_i", "commit_i",
                     "read_valid_i", "read_way_i", "read_index_i", "event_ready_i"):
            getattr(dut, name).value = 0

    async def start(self, wait_init=True):
        await reset(self.dut)
        cocotb.start_soon(self._run())
        if wait_init:
            while not self.dut.init_done_o.value:
                await ClockCycles(self.dut.clk_i, 16)

    async def _run(self):
        dut = self.dut
        desc_valid = [dut.desc0_valid_i, dut.desc1_valid_i]
        desc_data = [dut.desc0_i, dut.desc1_i]
        desc_ready = [dut.desc0_ready_o, dut.desc1_ready_o]
        while True:
            await next_cycle(dut)
            self.cycle += 1
            for leg in range(2):
                if self.sources[leg]:
                    desc_valid[leg].value = 1
                    desc_data[leg].value = RX_DESC.pack(**self.sources[leg][0])
                else:
                    desc_valid[leg].value = 0
            if self.cmds:
                dut.cmd_valid_i.value = 1
                dut.cmd_i.value = FLOW_CMD.pack(**self.cmds[0])
            else:
                dut.cmd_valid_i.value = 0

            dut.stage_valid_i.value = 0
            dut.stage_clear_i.value = 0
            dut.commit_i.value = 0
            dut.read_valid_i.value = 0
            if self.ops:
                op = self.ops.popleft()
                if op[0] == "stage":
                    way, index, valid, key, flow = op[1]
                    entry = LK_ENTRY.pack(valid=valid, key=key, flow=flow)
                    dut.stage_valid_i.value = 1
                    dut.stage_i.value = LK_STAGE.pack(way=way, index=index, entry=entry)
                elif op[0] == "clear":
                    dut.stage_clear_i.value = 1
                elif op[0] == "commit":
                    dut.commit_i.value = 1
                    self.commit_events.append(("commit", self.cycle))
                elif op[0] == "read":
                    self.read_cycle = self.cycle
                    dut.read_valid_i.value = 1
                    dut.read_way_i.value = op[1]
                    dut.read_index_i.value = op[2]

            if self.ready_rng is not None:
                self.event_ready = int(self.ready_rng.random() < 0.5)
            dut.event_ready_i.value = self.event_ready

            await sample_point(dut)
            if self.in_reset and dut.rst_ni.value:
                self.release_cycle = self.cycle
            self.in_reset = not dut.rst_ni.value
            if self.in_reset:
                for name in ("desc0_ready_o", "desc1_ready_o", "cmd_ready_o", "event_valid_o",
                             "cnt_valid_o", "read_done_o", "commit_done_o", "commit_busy_o",
                             "init_done_o"):
                    assert not getattr(dut, name).value, f"{name} high in reset"
            if self.init_cycle is None and dut.init_done_o.value:
                self.init_cycle = self.cycle
            for leg in range(2):
                if self.sources[leg] and desc_ready[leg].value:
                    self.accepted.append((self.cycle, "packet", self.sources[leg].popleft()))
            if self.cmds and dut.cmd_ready_o.value:
                self.accepted.append((self.cycle, "command", self.cmds.popleft()))
            if dut.event_valid_o.value and self.event_ready:
                event = LK_EVENT.unpack(value_of(dut.event_o))
                event["desc"] = RX_DESC.unpack(event["desc"])
                self.events.append((self.cycle, event))
            if dut.cnt_valid_o.value:
                count = LEG_COUNT.unpack(value_of(dut.cnt_o))
                assert count["counter"] == RXC["LOOKUP_MISS"]
                self.misses.append(count["leg"])
            if dut.commit_done_o.value:
                self.commit_events.append(("done", self.cycle))
            if dut.commit_busy_o.value:
                self.busy_cycles.append(self.cycle)
            if dut.read_done_o.value:
                self.read_results.append((self.cycle, LK_ENTRY.unpack(value_of(dut.read_entry_o))))

    # Software side
    async def commit(self, writes):
        """Stage the writes, commit them and wait for the done pulse."""
        assert len(writes) <= STAGE_DEPTH
        for write in writes:
            self.ops.append(("stage", write))
        self.ops.append(("commit",))
        done_before = sum(1 for kind, _ in self.commit_events if kind == "done")
        while sum(1 for kind, _ in self.commit_events if kind == "done") == done_before:
            await ClockCycles(self.dut.clk_i, 1)
        assert value_of(self.dut.stage_count_o) == 0

    async def read(self, way, index):
        count = len(self.read_results)
        self.ops.append(("read", way, index))
        while len(self.read_results) == count:
            await ClockCycles(self.dut.clk_i, 1)
        return self.read_results[-1][1]

    def lookup(self, key, seq=0):
        desc = key_desc(key, seq)
        self.sources[desc["leg"]].append(desc)

    async def drain(self):
        while (self.sources[0] or self.sources[1] or self.cmds or self.ops
               or len(self.events) < len(self.accepted)):
            await ClockCycles(self.dut.clk_i, 8)
        await ClockCycles(self.dut.clk_i, 8)
        assert len(self.events) == len(self.accepted)

    def check_order(self):
        """Each event belongs to the item accepted at the same position."""
        for (_, kind, item), (_, event) in zip(self.accepted, self.events):
            if kind == "command":
                assert event["kind"] == LK_COMMAND
                assert event["cmd"] == item["cmd"] and event["flow"] == item["flow"]
            else:
                assert event["kind"] == LK_PACKET
                assert event["desc"] == item, "event carries another descriptor"


def check_against(table, tb, start=0):
    misses = [0, 0]
    for (_, kind, item), (_, event) in list(zip(tb.accepted, tb.events))[start:]:
        if kind != "packet":
            continue
        flow = table.lookup(desc_key(item))
        if flow is None:
            assert event["hit"] == 0, "hit on a key that is not in the table"
            misses[item["leg"]] += 1
        else:
            assert event["hit"] == 1, "miss on a key in the table"
            assert event["flow"] == flow, f"flow {event['flow']} != {flow}"
    return misses


async def make_tb(dut):
    tb = LookupTb(dut)
    await tb.start()
    return tb


async def insert_all(tb, table, keys, rng):
    flows = {}
    for key in keys:
        flow = rng.randrange(512)
        writes = table.plan_insert(key, flow)
        assert writes is not None, "no placement within seven moves"
        await tb.commit(writes)
        table.apply(writes)
        flows[key] = flow
    return flows


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_init(dut):
    """Nothing is accepted while the valid bits are cleared."""
    tb = LookupTb(dut)
    await tb.start(wait_init=False)
    start = tb.cycle
    tb.lookup(lookup_key(0, 0xEF000001, 1000))
    tb.cmds.append({"cmd": FLOW_CMD_ENABLE, "flow": 5})
    await tb.drain()
    dut._log.info("init done in cycle %d after reset", tb.init_cycle - start)
    assert tb.init_cycle - start == 1024
    assert all(cycle >= tb.init_cycle for cycle, _, _ in tb.accepted)
    tb.check_order()
    assert tb.events[0][1]["kind"] == LK_COMMAND
    assert tb.events[1][1]["hit"] == 0
    assert tb.misses == [0]


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_lookup_basic(dut):
    """Hits in every way, the lowest way wins, readback, misses counted."""
    tb = await make_tb(dut)
    table = Table()
    rng = seeded("basic")
    keys = random_keys(rng, 16)
    writes = []
    for number, key in enumerate(keys[:8]):
        way = number % WAYS
        writes.append((way, h3_index(way, key), 1, key, 100 + number))
    await tb.commit(writes)
    table.apply(writes)

    # The same key in ways 3 and 1 with other flows: way 1 wins
    twin = keys[8]
    writes = [(3, h3_index(3, twin), 1, twin, 7), (1, h3_index(1, twin), 1, twin, 9)]
    await tb.commit(writes)
    table.apply(writes)
    assert table.lookup(twin) == 9

    for number, key in enumerate(keys * 3):
        tb.lookup(key, number)
    await tb.drain()
    tb.check_order()
    misses = check_against(table, tb)
    assert tb.misses.count(0) == misses[0] and tb.misses.count(1) == misses[1]

    for way, index, valid, key, flow in writes:
        entry = await tb.read(way, index)
        assert entry == {"valid": valid, "key": key, "flow": flow}
    empty = (2, h3_index(2, keys[15]) ^ 1)
    if table.ways[empty[0]][empty[1]] is None:
        assert (await tb.read(*empty))["valid"] == 0


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_join_and_commands(dut):
    """Round robin between full legs and commands ahead of descriptors."""
    tb = await make_tb(dut)
    keys0 = [lookup_key(0, 0xEF000000 + number, 5004) for number in range(40)]
    keys1 = [lookup_key(1, 0xEF000000 + number, 5004) for number in range(40)]
    for number in range(40):
        tb.lookup(keys0[number], number)
        tb.lookup(keys1[number], number)
    await ClockCycles(dut.clk_i, 20)
    tb.cmds.append({"cmd": FLOW_CMD_DISABLE, "flow": 300})
    await ClockCycles(dut.clk_i, 3)
    tb.cmds.append({"cmd": FLOW_CMD_ENABLE, "flow": 301})
    await tb.drain()
    tb.check_order()

    # Both legs valid every cycle: the legs alternate and no cycle is lost
    packets = [(cycle, item["leg"]) for cycle, kind, item in tb.accepted if kind == "packet"]
    commands = [cycle for cycle, kind, _ in tb.accepted if kind == "command"]
    assert len(commands) == 2
    for (cycle_a, leg_a), (cycle_b, leg_b) in zip(packets, packets[1:]):
        if cycle_b >= packets[-1][0] - 1:
            break
        assert leg_a != leg_b, "legs did not alternate"
        assert cycle_b - cycle_a == (2 if cycle_a + 1 in commands else 1)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_backpressure(dut):
    """Event ready low half of the time: nothing lost, order kept."""
    tb = await make_tb(dut)
    tb.ready_rng = seeded("ready")
    table = Table()
    rng = seeded("backpressure")
    keys = random_keys(rng, 64)
    flows = await insert_all(tb, table, keys[:32], rng)
    assert len(flows) == 32
    for number in range(600):
        tb.lookup(rng.choice(keys), number)
        if number % 97 == 0:
            tb.cmds.append({"cmd": FLOW_CMD_ENABLE, "flow": number % 512})
    await tb.drain()
    tb.check_order()
    misses = check_against(table, tb)
    assert len(tb.misses) == sum(misses)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_commit_during_lookups(dut):
    """Every lookup sees a batch entirely or not at all, and a moved key never misses."""
    tb = await make_tb(dut)
    table = Table()
    rng = seeded("atomic")
    keys = random_keys(rng, 80)
    present = keys[:48]
    await insert_all(tb, table, present, rng)
    spare = keys[48:]

    for size in range(1, STAGE_DEPTH + 1):
        writes = []
        moved = []
        candidates = [key for key in present if table.locate(key)]
        rng.shuffle(candidates)
        while len(writes) < size:
            key = candidates.pop()
            way, index = table.locate(key)
            action = rng.choice(["flow", "move", "delete", "insert"])
            if action == "move" and len(writes) + 2 <= size:
                for other in range(WAYS):
                    target = (other, h3_index(other, key))
                    if other != way and table.ways[other][target[1]] is None \
                            and all((w[0], w[1]) != target for w in writes):
                        writes += [(other, target[1], 1, key, 400 + size),
                                   (way, index, 0, 0, 0)]
                        moved.append(key)
                        break
            elif action == "delete":
                writes.append((way, index, 0, 0, 0))
            elif action == "insert" and spare:
                new = spare.pop()
                for other in range(WAYS):
                    target = (other, h3_index(other, new))
                    if table.ways[other][target[1]] is None \
                            and all((w[0], w[1]) != target for w in writes):
                        writes.append((other, target[1], 1, new, 450 + size))
                        present.append(new)
                        break
            else:
                writes.append((way, index, 1, key, 300 + size * 8 + len(writes)))
            if not candidates:
                break
        old = table.copy()
        new = table.copy()
        new.apply(writes)
        touched = sorted({w[3] for w in writes if w[2]} | {old.ways[w[0]][w[1]][0]
                          for w in writes if old.ways[w[0]][w[1]] is not None})

        # Both legs busy with the touched keys while the batch commits
        start = len(tb.accepted)
        for number in range(60):
            key = touched[number % len(touched)]
            tb.lookup(key, number)
            tb.lookup(touched[(number * 7 + 3) % len(touched)], number + 1)
        await ClockCycles(dut.clk_i, 10 + size)
        await tb.commit(writes)
        table = new
        await tb.drain()
        tb.check_order()

        seen_new = False
        for (_, kind, item), (_, event) in list(zip(tb.accepted, tb.events))[start:]:
            key = desc_key(item)
            result = event["flow"] if event["hit"] else None
            before, after = old.lookup(key), new.lookup(key)
            assert result in (before, after), "lookup saw part of a batch"
            if before != after:
                if result == after:
                    seen_new = True
                else:
                    assert not seen_new, "lookup saw the old table after the new one"
            if key in moved:
                assert result is not None, "moved key missed"
        assert seen_new or all(old.lookup(k) == new.lookup(k) for k in touched)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_commit_timing(dut):
    """Commit length, busy window and lookup hold-off for batches of 1 to 8."""
    tb = await make_tb(dut)
    rng = seeded("timing")
    keys = random_keys(rng, 8)
    for size in range(1, STAGE_DEPTH + 1):
        for number in range(80):
            tb.lookup(lookup_key(0, 0xEF100000 + number, 1), number)
            tb.lookup(lookup_key(1, 0xEF100000 + number, 1), number)
        await ClockCycles(dut.clk_i, 12)
        writes = [(number % WAYS, h3_index(number % WAYS, key), 1, key, size)
                  for number, key in enumerate(keys[:size])]
        busy_before = len(tb.busy_cycles)
        await tb.commit(writes)
        commit_cycle = [cycle for kind, cycle in tb.commit_events if kind == "commit"][-1]
        done_cycle = [cycle for kind, cycle in tb.commit_events if kind == "done"][-1]
        busy = tb.busy_cycles[busy_before:]
        accepted = {cycle for cycle, _, _ in tb.accepted}
        held = [cycle for cycle in range(commit_cycle + 1, done_cycle) if cycle not in accepted]
        dut._log.info("batch of %d: done after %d cycles, busy %d, lookups held %d", size,
                      done_cycle - commit_cycle, len(busy), len(held))
        assert done_cycle - commit_cycle == size + 1
        assert len(busy) == size
        assert len(held) == size - 1
        await tb.drain()
    tb.check_order()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_2048_keys(dut):
    """2,048 keys placed by staged commits, then every key hits."""
    tb = await make_tb(dut)
    table = Table()
    rng = seeded("2048")
    keys = random_keys(rng, 2048 + 256)
    flows = await insert_all(tb, table, keys[:2048], rng)
    for number, key in enumerate(keys[:2048]):
        tb.lookup(key, number)
    for number, key in enumerate(keys[2048:]):
        tb.lookup(key, number)
    await tb.drain()
    tb.check_order()
    hits = {desc_key(item): event["flow"] for (_, _, item), (_, event)
            in zip(tb.accepted, tb.events) if event["hit"]}
    assert hits == flows, "a key did not hit its flow"
    assert len(tb.misses) == 256
    for way, index in [(way, rng.randrange(DEPTH)) for way in range(WAYS) for _ in range(8)]:
        entry = await tb.read(way, index)
        want = table.ways[way][index]
        if want is None:
            assert entry["valid"] == 0
        else:
            assert entry == {"valid": 1, "key": want[0], "flow": want[1]}


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_read_in_traffic(dut):
    """A readback completes while both legs are saturated."""
    tb = await make_tb(dut)
    key = lookup_key(1, 0xEF0000AA, 6000)
    await tb.commit([(2, h3_index(2, key), 1, key, 77)])
    for number in range(200):
        tb.lookup(lookup_key(0, 0xEF200000 + number, 2), number)
        tb.lookup(lookup_key(1, 0xEF200000 + number, 2), number)
    await ClockCycles(dut.clk_i, 20)
    entry = await tb.read(2, h3_index(2, key))
    assert entry == {"valid": 1, "key": key, "flow": 77}
    latency = tb.read_results[-1][0] - tb.read_cycle
    dut._log.info("readback done %d cycles after the request", latency)
    assert latency == 4
    await tb.drain()
    tb.check_order()


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_latency(dut):
    """Cycles from a descriptor handshake to its event."""
    tb = await make_tb(dut)
    tb.lookup(lookup_key(0, 0xEF000001, 1000))
    await tb.drain()
    latency = tb.events[0][0] - tb.accepted[0][0]
    dut._log.info("lookup latency %d cycles", latency)
    assert latency == 3


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_reset_in_traffic(dut):
    """Reset with lookups in flight: the table is cleared again and traffic resumes."""
    tb = await make_tb(dut)
    key = lookup_key(0, 0xEF000077, 7000)
    await tb.commit([(0, h3_index(0, key), 1, key, 12)])
    for number in range(100):
        tb.lookup(key, number)
        tb.lookup(lookup_key(1, 0xEF300000 + number, 3), number)
    await ClockCycles(dut.clk_i, 30)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 4)
    tb.sources = [deque(), deque()]
    tb.accepted.clear()
    tb.events.clear()
    tb.misses.clear()
    tb.init_cycle = None
    tb.lookup(key, 1)
    tb.cmds.append({"cmd": FLOW_CMD_ENABLE, "flow": 12})
    await next_cycle(dut)
    dut.rst_ni.value = 1
    await tb.drain()
    assert tb.init_cycle - tb.release_cycle == 1024
    tb.check_order()
    assert tb.events[1][1]["hit"] == 0, "an entry survived reset"
    await tb.commit([(3, h3_index(3, key), 1, key, 13)])
    tb.lookup(key, 2)
    await tb.drain()
    assert tb.events[-1][1]["hit"] == 1 and tb.events[-1][1]["flow"] == 13


# -----------------------------------------------------------------------------
# Throughput
# -----------------------------------------------------------------------------

CLOCK_MHZ = 480
RATE_DESCRIPTORS = 3000


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def test_lookup_rate(dut):
    """Both legs offer a descriptor in every cycle: one is taken per cycle."""
    tb = await make_tb(dut)
    table = Table()
    rng = seeded("rate")
    keys = [sorted({lookup_key(leg, 0xEF400000 | number, rng.getrandbits(16))
                    for number in range(48)}) for leg in range(2)]
    await insert_all(tb, table, keys[0][:32] + keys[1][:32], rng)

    # Hits and misses mixed, queued before the first cycle of the window
    start = len(tb.accepted)
    for number in range(RATE_DESCRIPTORS):
        for leg in range(2):
            tb.lookup(rng.choice(keys[leg]), number)
    await tb.drain()
    tb.check_order()
    misses = check_against(table, tb, start)
    assert tb.misses.count(0) == misses[0] and tb.misses.count(1) == misses[1]

    # Window from the first acceptance to the last cycle with both legs full
    cycles = [cycle for cycle, kind, _ in tb.accepted[start:] if kind == "packet"]
    legs = [item["leg"] for _, kind, item in tb.accepted[start:] if kind == "packet"]
    last_leg = legs[-1]
    both_until = max(cycle for cycle, leg in zip(cycles, legs) if leg != last_leg)
    window = [cycle for cycle in cycles if cycle <= both_until]
    span = window[-1] - window[0] + 1
    rate = len(window) / span * CLOCK_MHZ
    gaps = sum(1 for a, b in zip(window, window[1:]) if b - a > 1)
    summary = (f"lookup took {len(window)} descriptors in {span} cycles with both legs "
               f"offering, {rate:.1f} M/s at {CLOCK_MHZ} MHz, {gaps} idle cycles, "
               f"{sum(misses)} misses")
    dut._log.info(summary)
    Path("lookup_rate.txt").write_text(summary + "\n")
    assert len(window) == span, summary
